// Context guard unit test: random traffic checked against a cycle model

module tb_cpt_ctx;
  import cpt_pkg::*;

  parameter int unsigned NumLanes = 5;
  parameter int unsigned PhaseCycles = 3000;
  localparam int unsigned NumBits = NumLanes * LaneBits;
  localparam int unsigned OpWatchdog = 400;

  // ---------------------------------------------------------------------------
  // Clock, resets and the device
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n_ext = 1'b1;
  logic phy_rst_n_ext = 1'b1;
  logic rst_n;
  logic phy_rst_n;
  logic blk_iso;

  cpt_rst_ctrl u_rst_ctrl (
    .clk_i      (clk),
    .rst_ni     (rst_n_ext),
    .phy_rst_ni (phy_rst_n_ext),
    .phy_rst_no (phy_rst_n),
    .blk_iso_o  (blk_iso),
    .blk_rst_no (rst_n)
  );

  // Stimulus as the units drive it; every block-domain source is quiet in reset
  phy_wr_t   seq_wr_tb;
  phy_wr_t   edge_wr_tb;
  logic      chkpt_tb;
  logic      arm_tb;
  err_t      err_tb;
  ureg_req_t ureg_req_tb;
  wb_wr_t    wb_wr_tb;
  wb_rd_t    wb_rd_tb;
  sub_req_t  res_req_tb;
  logic      set_ok;
  logic      set_frozen;
  logic      bursts_busy;

  phy_wr_t   seq_wr;
  phy_wr_t   edge_wr;
  logic      chkpt;
  logic      arm;
  err_t      err;
  ureg_req_t ureg_req;
  wb_wr_t    wb_wr;
  wb_rd_t    wb_rd;
  sub_req_t  res_req;

  assign seq_wr = rst_n ? seq_wr_tb : '0;
  assign edge_wr = rst_n ? edge_wr_tb : '0;
  assign chkpt = rst_n && chkpt_tb;
  assign arm = rst_n && arm_tb;
  assign err = rst_n ? err_tb : '0;
  assign ureg_req = rst_n ? ureg_req_tb : '0;
  assign wb_wr = rst_n ? wb_wr_tb : '0;
  assign wb_rd = rst_n ? wb_rd_tb : '0;
  assign res_req = rst_n ? res_req_tb : '0;

  logic             wr_ready;
  logic             edge_wr_ready;
  phy_set_t         live;
  logic             dirty;
  logic             set_change;
  logic             win_err;
  ureg_rsp_t        ureg_rsp;
  logic             wb_wr_ready;
  ureg_rsp_t        wb_rd_rsp;
  logic             wb_empty;
  stat_wr_t         stat_wr;
  sub_rsp_t         res_rsp;
  logic             ram_en;
  logic             ram_we;
  logic [ResAw-1:0] ram_addr;
  logic [31:0]      ram_wdata;
  logic [31:0]      ram_rdata;

  cpt_ctx #(
    .NumLanes(NumLanes)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .phy_rst_ni    (phy_rst_n),
    .blk_iso_i     (blk_iso),
    .seq_wr_i      (seq_wr),
    .edge_wr_i     (edge_wr),
    .wr_ready_o    (wr_ready),
    .edge_wr_ready_o(edge_wr_ready),
    .set_ok_i      (set_ok),
    .set_frozen_i  (set_frozen),
    .bursts_busy_i (bursts_busy),
    .chkpt_i       (chkpt),
    .commit_arm_i  (arm),
    .err_i         (err),
    .live_o        (live),
    .dirty_o       (dirty),
    .set_change_o  (set_change),
    .win_err_o     (win_err),
    .ureg_req_i    (ureg_req),
    .ureg_rsp_o    (ureg_rsp),
    .wb_wr_i       (wb_wr),
    .wb_wr_ready_o (wb_wr_ready),
    .wb_rd_i       (wb_rd),
    .wb_rd_rsp_o   (wb_rd_rsp),
    .wb_empty_o    (wb_empty),
    .stat_wr_o     (stat_wr),
    .res_req_i     (res_req),
    .res_rsp_o     (res_rsp),
    .ram_en_o      (ram_en),
    .ram_we_o      (ram_we),
    .ram_addr_o    (ram_addr),
    .ram_wdata_o   (ram_wdata),
    .ram_rdata_i   (ram_rdata)
  );

  cpt_ram_1p #(
    .Depth (ResWords),
    .Width (32)
  ) u_ram (
    .clk_i   (clk),
    .en_i    (ram_en),
    .we_i    (ram_we),
    .addr_i  (ram_addr),
    .wdata_i (ram_wdata),
    .rdata_o (ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int unsigned errors = 0;
  int unsigned cycle = 0;
  bit          traffic_on = 1'b0;
  bit          force_chkpt = 1'b0;
  bit          agents_on = 1'b0;
  bit          force_err = 1'b0;
  bit          engine_manual = 1'b0;
  bit          freeze_arm = 1'b0;
  int unsigned err_permille = 5;
  int unsigned chkpt_percent = 6;
  int unsigned addr_pool = 12;

  // Event counts, checked at the end so every case was really exercised
  int unsigned n_set_apply = 0;
  int unsigned n_set_refused = 0;
  int unsigned n_frozen_refused = 0;
  int unsigned n_edge_held = 0;
  int unsigned n_release = 0;
  int unsigned n_commit = 0;
  int unsigned n_chkpt_unarmed_dirty = 0;
  int unsigned n_restore_change = 0;
  int unsigned n_err_chkpt = 0;
  int unsigned n_ram_drain = 0;
  int unsigned n_stat_drain = 0;
  int unsigned n_drop_entries = 0;
  int unsigned n_rd_buf_hit = 0;
  int unsigned n_rd_uncommitted_hit = 0;
  int unsigned n_rd_ram = 0;
  int unsigned n_rd_multi = 0;
  int unsigned n_full = 0;
  int unsigned n_contention = 0;
  int unsigned n_apb_read = 0;
  int unsigned n_apb_refused = 0;
  int unsigned n_ureg = 0;
  int unsigned n_blk_reset = 0;
  int unsigned n_phy_reset = 0;
  int unsigned n_first_access = 0;

  // Nothing is judged at the first edge. The resets come from the flops of
  // cpt_rst_ctrl, and one that starts at 0 gives no falling edge, so the flops
  // behind it keep their random start values until that edge. The resets are
  // held for the next edges too, which reset the model again.
  function automatic void fail(string what);
    if (cycle <= 1) return;
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  typedef struct {
    wb_kind_e    kind;
    logic [7:0]  addr;
    logic [31:0] data;
  } entry_t;

  phy_set_t    live_m;
  phy_set_t    committed_m;
  bit          arm_m;
  bit          change_m;
  bit          win_err_m;
  entry_t      queue_m[$];
  int unsigned committed_count_m;
  logic [31:0] ram_m[ResWords];

  // Pending reads as the model sees them
  bit          last_grant_seq;
  bit          rd_pending;
  logic [31:0] rd_expect;
  bit          res_pending;
  bit          res_expect_err;
  logic [31:0] res_allowed[$];
  logic [ResAw-1:0] res_word;
  bit          ureg_pending;
  logic [31:0] ureg_expect;

  function automatic phy_set_t merge(phy_set_t base, phy_wr_t wr);
    phy_set_t result;
    result = base;
    for (int unsigned b = 0; b < NumBits; b++) begin
      if (wr.mask.rd_dq[b]) result.rd_dq[b] = wr.value.rd_dq[b];
      if (wr.mask.wr_dq[b]) result.wr_dq[b] = wr.value.wr_dq[b];
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (wr.mask.wr_dqs[l]) result.wr_dqs[l] = wr.value.wr_dqs[l];
      if (wr.mask.rd_gate[l]) result.rd_gate[l] = wr.value.rd_gate[l];
      if (wr.mask.rd_vref[l]) result.rd_vref[l] = wr.value.rd_vref[l];
    end
    return result;
  endfunction

  function automatic logic [31:0] phy_code(phy_set_t set, phy_index_t index);
    logic [31:0] value;
    value = '0;
    case (index.cls)
      PhyRdDq: if (index.index < NumBits) value = 32'(set.rd_dq[index.index]);
      PhyWrDq: if (index.index < NumBits) value = 32'(set.wr_dq[index.index]);
      PhyWrDqs: if (index.index < NumLanes) value = 32'(set.wr_dqs[index.index]);
      PhyRdGate: if (index.index < NumLanes) value = 32'(set.rd_gate[index.index]);
      PhyRdVref: if (index.index < NumLanes) value = 32'(set.rd_vref[index.index]);
      default: value = '0;
    endcase
    return value;
  endfunction

  // Youngest value of an address in buffer and RAM
  function automatic logic [31:0] read_value(logic [7:0] addr, output bit in_buf,
                                             output bit uncommitted);
    int hits;
    logic [31:0] value;
    in_buf = 1'b0;
    uncommitted = 1'b0;
    hits = 0;
    value = ram_m[addr];
    for (int i = queue_m.size() - 1; i >= 0; i--) begin
      if (queue_m[i].kind == WbRam && queue_m[i].addr == addr) begin
        if (!in_buf) begin
          in_buf = 1'b1;
          uncommitted = i >= int'(committed_count_m);
          value = queue_m[i].data;
        end
        hits++;
      end
    end
    if (hits > 1) n_rd_multi++;
    return value;
  endfunction

  task automatic model_reset_block();
    queue_m.delete();
    committed_count_m = 0;
    arm_m = 1'b0;
    rd_pending = 1'b0;
    res_pending = 1'b0;
    ureg_pending = 1'b0;
    last_grant_seq = 1'b1;
  endtask

  // One clock edge: compare the outputs of the ending cycle, then step the model
  always @(posedge clk) begin
    phy_wr_t   wr;
    bit        take;
    bit        restore;
    bit        commit;
    phy_set_t  live_next;
    phy_set_t  committed_next;
    bit        hit;
    bit        uncommitted;
    logic [31:0] value;
    entry_t    head;
    int unsigned keep;
    phy_set_t  live_before;

    cycle++;
    live_before = live_m;

    // Settings, PHY domain
    if (!phy_rst_n) begin
      live_m = '0;
      committed_m = '0;
      change_m = 1'b0;
      win_err_m = 1'b0;
      model_reset_block();
    end else begin
      if (live !== live_m) fail("live settings differ from the model");
      if (dirty !== (live_m != committed_m)) fail("dirty flag wrong");
      if (set_change !== change_m) fail("set_change pulse wrong");
      if (wr_ready !== (!bursts_busy && !blk_iso)) fail("settings ready wrong");
      if (edge_wr_ready !== (!bursts_busy && !blk_iso && !set_frozen)) begin
        fail("edge settings ready wrong");
      end
      if (seq_wr.valid && edge_wr.valid) fail("testbench drove both setting writers");

      wr = seq_wr.valid ? seq_wr : edge_wr;
      take = wr.valid && !bursts_busy && !blk_iso && (seq_wr.valid || !set_frozen);
      restore = blk_iso || err.valid;
      commit = !restore && chkpt && (arm_m || arm);
      live_next = live_m;
      if (restore) begin
        live_next = committed_m;
      end else if (take && set_ok && !set_frozen) begin
        live_next = merge(live_m, wr);
        n_set_apply++;
      end
      committed_next = commit ? live_next : committed_m;
      if (take && !set_ok && !restore) n_set_refused++;
      if (take && set_ok && set_frozen && !restore) n_frozen_refused++;
      if (edge_wr.valid && !bursts_busy && !blk_iso && set_frozen) n_edge_held++;
      if (commit) n_commit++;
      if (chkpt && !commit && !restore && live_m != committed_m) n_chkpt_unarmed_dirty++;
      if (restore && live_m != committed_m) n_restore_change++;
      if (chkpt && err.valid) n_err_chkpt++;
      change_m = live_next != live_m;
      win_err_m = take && !(set_ok && !set_frozen) && !restore;
      if (win_err !== win_err_m) fail("win_err pulse wrong");
      live_m = live_next;
      committed_m = committed_next;
      if (!rst_n || blk_iso || err.valid || chkpt) begin
        arm_m = 1'b0;
      end else if (arm) begin
        arm_m = 1'b1;
      end
    end

    // Write buffer, block domain
    if (!rst_n) begin
      if (wb_wr_ready || wb_rd_rsp.valid || res_rsp.ready || ureg_rsp.valid) begin
        fail("a block-domain port answered in reset");
      end
      model_reset_block();
    end else begin
      if (wb_empty !== (queue_m.size() == 0)) fail("wb_empty wrong");
      if (queue_m.size() == WbDepth) n_full++;

      // Drain of the oldest committed entry
      if (committed_count_m > 0) begin
        head = queue_m.pop_front();
        committed_count_m--;
        if (head.kind == WbRam) begin
          if (!(ram_en && ram_we) || ram_addr !== head.addr || ram_wdata !== head.data) begin
            fail($sformatf("drain: expected RAM write %0h <= %h", head.addr, head.data));
          end
          if (stat_wr.valid) fail("status output during a RAM drain");
          ram_m[head.addr] = head.data;
          n_ram_drain++;
        end else begin
          if (!stat_wr.valid || stat_wr.kind !== head.kind || stat_wr.data !== head.data) begin
            fail($sformatf("drain: expected status kind %0d data %h", head.kind, head.data));
          end
          if (ram_en && ram_we) fail("RAM write during a status drain");
          n_stat_drain++;
        end
      end else begin
        if (ram_en && ram_we) fail("RAM write with nothing committed");
        if (stat_wr.valid) fail("status output with nothing committed");
      end

      // Sequencer read: the answer is fixed when the read is first seen,
      // because drains do not change the youngest value of an address
      if (wb_rd_rsp.valid) begin
        if (!rd_pending) fail("read response without a read");
        else if (wb_rd_rsp.rdata !== rd_expect) begin
          fail($sformatf("read data %h, expected %h", wb_rd_rsp.rdata, rd_expect));
        end
        rd_pending = 1'b0;
      end else if (wb_rd.valid && !rd_pending) begin
        rd_expect = read_value(wb_rd.addr, hit, uncommitted);
        rd_pending = 1'b1;
        if (hit) n_rd_buf_hit++;
        else n_rd_ram++;
        if (uncommitted) n_rd_uncommitted_hit++;
      end
      if (err.valid) rd_pending = 1'b0;

      // APB window: any value the RAM held while the read waited is legal
      if (res_pending) begin
        res_allowed.push_back(ram_m[res_word]);
      end
      if (res_rsp.ready) begin
        if (!res_pending) begin
          fail("window response without a request");
        end else if (res_rsp.err !== res_expect_err) begin
          fail("window error flag wrong");
        end else if (!res_expect_err) begin
          value = res_rsp.rdata;
          if (!(value inside {res_allowed})) begin
            fail($sformatf("window read %h not a RAM value of word %0d", value, res_word));
          end
          n_apb_read++;
        end else begin
          n_apb_refused++;
        end
        res_pending = 1'b0;
      end else if (res_req.valid && !res_pending) begin
        res_pending = 1'b1;
        res_word = res_req.addr[9:2];
        res_expect_err = res_req.write || res_req.addr[11:10] != 2'b00 ||
                         res_req.addr[1:0] != 2'b00;
        res_allowed.delete();
        res_allowed.push_back(ram_m[res_word]);
      end
      // The arbiter is internal: check its turn-taking from the request and
      // grant wires, since a loser only shows up as latency at the ports
      if (u_dut.u_wbuf.seq_port_req && u_dut.u_wbuf.res_port_req && !(ram_en && ram_we)) begin
        n_contention++;
        if (u_dut.u_wbuf.seq_grant == last_grant_seq) fail("readers did not take turns");
      end
      if (u_dut.u_wbuf.seq_grant) last_grant_seq = 1'b1;
      if (u_dut.u_wbuf.res_grant) last_grant_seq = 1'b0;

      // Buffer writes, then the error or checkpoint of this cycle
      if (wb_wr_ready && queue_m.size() >= WbDepth) fail("buffer ready while full");
      if (wb_wr.valid && wb_wr_ready) begin
        queue_m.push_back('{kind: wb_wr.kind, addr: wb_wr.addr, data: wb_wr.data});
      end
      if (err.valid) begin
        keep = committed_count_m;
        n_drop_entries += queue_m.size() - keep;
        while (queue_m.size() > keep) void'(queue_m.pop_back());
      end else if (chkpt) begin
        committed_count_m = queue_m.size();
      end
    end

    // Unit register reads, answered one cycle later
    if (!rst_n) begin
      ureg_pending = 1'b0;
    end else begin
      if (ureg_pending) begin
        if (!ureg_rsp.valid || ureg_rsp.rdata !== ureg_expect) begin
          fail($sformatf("ureg read %h, expected %h", ureg_rsp.rdata, ureg_expect));
        end
        n_ureg++;
      end else if (ureg_rsp !== '0) begin
        fail("ureg response without a read");
      end
      ureg_pending = ureg_req.valid && !ureg_req.write && ureg_req.addr.space == SpacePhy;
      ureg_expect = phy_code(live_before, phy_index_t'(ureg_req.addr.index));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic phy_wr_t random_setting_write();
    phy_wr_t wr;
    int unsigned style;
    wr = '0;
    wr.valid = 1'b1;
    style = $urandom_range(0, 3);
    for (int unsigned b = 0; b < MaxBits; b++) begin
      wr.value.rd_dq[b] = code_t'($urandom);
      wr.value.wr_dq[b] = code_t'($urandom);
      wr.mask.rd_dq[b] = style == 0 || (style == 1 && $urandom_range(0, 7) == 0);
      wr.mask.wr_dq[b] = style == 0 || (style == 2 && $urandom_range(0, 7) == 0);
    end
    for (int unsigned l = 0; l < MaxLanes; l++) begin
      wr.value.wr_dqs[l] = code_t'($urandom);
      wr.value.rd_gate[l] = code_t'($urandom);
      wr.value.rd_vref[l] = code_t'($urandom);
      wr.mask.wr_dqs[l] = style == 0 || (style == 3 && $urandom_range(0, 1) == 0);
      wr.mask.rd_gate[l] = style == 0 || (style == 3 && $urandom_range(0, 1) == 0);
      wr.mask.rd_vref[l] = style == 0 || (style == 1 && $urandom_range(0, 3) == 0);
    end
    return wr;
  endfunction

  // Mostly a few hot addresses, so reads meet buffered writes
  function automatic logic [7:0] random_addr();
    if ($urandom_range(0, 5) == 0) return 8'($urandom);
    return 8'($urandom_range(0, addr_pool - 1));
  endfunction

  // Sequencer and edge unit: one operation at a time, as the sequencer issues
  typedef enum int {
    OpWbWrite,
    OpWbRead,
    OpSetWrite,
    OpIdle
  } seq_op_e;

  seq_op_e first_op = OpWbRead;

  // Hold a request until its handshake, an error or the block reset ends it
  task automatic hold_until(seq_op_e op, string what, bit edge_writer = 1'b0);
    int unsigned waited;
    logic done;
    waited = 0;
    forever begin
      @(posedge clk);
      case (op)
        OpWbWrite: done = wb_wr_ready;
        OpWbRead: done = wb_rd_rsp.valid;
        default: done = edge_writer ? edge_wr_ready : wr_ready;
      endcase
      if (done || err.valid || !rst_n) break;
      waited++;
      if (waited > OpWatchdog) begin
        fail({"watchdog: ", what, " never completed"});
        break;
      end
    end
  endtask

  initial begin : seq_agent
    seq_op_e op;
    bit      rst_seen;
    seq_wr_tb = '0;
    edge_wr_tb = '0;
    wb_wr_tb = '0;
    wb_rd_tb = '0;
    rst_seen = 1'b1;
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n || !agents_on) begin
        rst_seen = 1'b1;
        continue;
      end
      if (rst_seen) begin
        // First cycle out of reset: always start an access here
        rst_seen = 1'b0;
        op = first_op;
        first_op = seq_op_e'((int'(first_op) + 1) % 3);
        n_first_access++;
      end else if (!traffic_on) begin
        continue;
      end else begin
        case ($urandom_range(
          0, 9
        ))
          0, 1, 2, 3: op = OpWbWrite;
          4, 5: op = OpWbRead;
          6, 7: op = OpSetWrite;
          default: op = OpIdle;
        endcase
      end
      case (op)
        OpWbWrite: begin
          wb_wr_tb.valid = 1'b1;
          case ($urandom_range(
            0, 7
          ))
            0: wb_wr_tb.kind = WbStatus;
            1: wb_wr_tb.kind = WbIrq;
            default: wb_wr_tb.kind = WbRam;
          endcase
          wb_wr_tb.addr = random_addr();
          wb_wr_tb.data = $urandom;
          hold_until(OpWbWrite, "buffer write");
          #1;
          wb_wr_tb = '0;
        end
        OpWbRead: begin
          wb_rd_tb.valid = 1'b1;
          wb_rd_tb.addr = random_addr();
          hold_until(OpWbRead, "buffer read");
          #1;
          wb_rd_tb = '0;
        end
        OpSetWrite: begin
          if ($urandom_range(0, 1) == 0) begin
            seq_wr_tb = random_setting_write();
            hold_until(OpSetWrite, "sequencer setting write");
          end else begin
            edge_wr_tb = random_setting_write();
            hold_until(OpSetWrite, "edge setting write", 1'b1);
          end
          #1;
          seq_wr_tb = '0;
          edge_wr_tb = '0;
        end
        default: begin
        end
      endcase
    end
  end

  // Checker: checkpoints, arms and errors at any time
  initial begin : checker_agent
    chkpt_tb = 1'b0;
    arm_tb = 1'b0;
    err_tb = '0;
    forever begin
      @(posedge clk);
      #1;
      chkpt_tb = force_chkpt || freeze_arm || (traffic_on && $urandom_range(0, 99) < chkpt_percent);
      arm_tb = freeze_arm || (traffic_on && $urandom_range(0, 99) < 4);
      freeze_arm = 1'b0;
      err_tb.valid = force_err || (traffic_on && $urandom_range(0, 999) < err_permille);
      err_tb.cls = err_class_e'($urandom_range(1, 12));
    end
  end

  // Windows, releases and the capture interlock as the command engine drives
  // them. A window is granted at random and frozen by a release at random,
  // with an arm as SETC gives it. The release ends the window only with live
  // equal to committed and no error in its cycle, and an error ends the
  // freeze. The engine is in reset with the block.
  initial begin : engine_agent
    bit release_now;
    bit err_seen;
    set_ok = 1'b1;
    set_frozen = 1'b0;
    bursts_busy = 1'b0;
    forever begin
      @(posedge clk);
      release_now = set_ok && set_frozen && !dirty && !err.valid && rst_n;
      err_seen = err.valid;
      #1;
      if (engine_manual) begin
        bursts_busy = 1'b0;
        continue;
      end
      if ($urandom_range(0, 15) == 0) bursts_busy = !bursts_busy;
      if (!rst_n) begin
        set_ok = 1'b0;
        set_frozen = 1'b0;
      end else if (err_seen && set_frozen) begin
        set_frozen = 1'b0;
      end else if (release_now && $urandom_range(0, 3) == 0) begin
        set_ok = 1'b0;
        set_frozen = 1'b0;
        n_release++;
      end else if (!set_ok) begin
        set_ok = $urandom_range(0, 7) == 0;
      end else if (!set_frozen && $urandom_range(0, 29) == 0) begin
        set_frozen = 1'b1;
        freeze_arm = 1'b1;
      end
    end
  end

  // APB window reads through the registers' sub-bus
  initial begin : apb_agent
    bit rst_seen;
    res_req_tb = '0;
    rst_seen = 1'b1;
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n || !agents_on) begin
        rst_seen = 1'b1;
        continue;
      end
      if (rst_seen || (traffic_on && $urandom_range(0, 3) == 0)) begin
        rst_seen = 1'b0;
        res_req_tb.valid = 1'b1;
        res_req_tb.write = $urandom_range(0, 9) == 0;
        res_req_tb.addr = {2'b00, 8'($urandom_range(0, addr_pool - 1)), 2'b00};
        if ($urandom_range(0, 19) == 0) res_req_tb.addr = SubAw'($urandom);
        res_req_tb.wdata = $urandom;
        begin : hold
          int unsigned waited;
          waited = 0;
          forever begin
            @(posedge clk);
            if (res_rsp.ready || !rst_n) break;
            waited++;
            if (waited > OpWatchdog) begin
              fail("watchdog: window read never completed");
              break;
            end
          end
        end
        #1;
        res_req_tb = '0;
      end
    end
  end

  // Microcode reads of the live codes
  initial begin : ureg_agent
    ureg_req_tb = '0;
    forever begin
      @(posedge clk);
      #1;
      ureg_req_tb = '0;
      if (rst_n && agents_on && $urandom_range(0, 3) == 0) begin
        ureg_req_tb.valid = 1'b1;
        ureg_req_tb.write = $urandom_range(0, 7) == 0;
        ureg_req_tb.addr.space = $urandom_range(0, 5) == 0 ? SpaceEdge : SpacePhy;
        ureg_req_tb.addr.index = {phy_class_e'($urandom_range(0, 4)), 2'b00, 1'b0,
                                  6'($urandom_range(0, MaxBits + 2))};
        ureg_req_tb.wdata = $urandom;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic phase(string name);
    $display("cycle %0d: %s", cycle, name);
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic block_reset_in_traffic();
    phy_set_t committed_before;
    run($urandom_range(50, 300));
    n_blk_reset++;
    #2;
    rst_n_ext = 1'b0;
    // Commits stop when isolation rises, so this is the recovery point
    @(posedge blk_iso);
    #1;
    committed_before = committed_m;
    run($urandom_range(1, 8));
    #2;
    rst_n_ext = 1'b1;
    @(posedge rst_n);
    #1;
    if (live !== committed_before) fail("block reset changed the committed settings");
    if (dirty) fail("dirty after a block reset");
  endtask

  task automatic phy_reset_in_traffic();
    run($urandom_range(50, 300));
    n_phy_reset++;
    #3;
    phy_rst_n_ext = 1'b0;
    run($urandom_range(1, 6));
    #2;
    phy_rst_n_ext = 1'b1;
    @(posedge rst_n);
    #1;
    if (live !== '0) fail("PHY reset left a nonzero code");
  endtask

  task automatic drain_all();
    traffic_on = 1'b0;
    run(OpWatchdog + 20);
    force_chkpt = 1'b1;
    run(2);
    force_chkpt = 1'b0;
    run(WbDepth + 4);
    if (!wb_empty) fail("buffer not empty after the final checkpoint");
    for (int unsigned a = 0; a < ResWords; a++) begin
      if (u_ram.mem_q[a] !== ram_m[a]) begin
        fail($sformatf("RAM word %0d holds %h, expected %h", a, u_ram.mem_q[a], ram_m[a]));
      end
    end
  endtask

  task automatic direct_write(wb_kind_e kind, logic [7:0] addr, logic [31:0] data);
    @(posedge clk);
    #1;
    wb_wr_tb = '{valid: 1'b1, kind: kind, addr: addr, data: data};
    hold_until(OpWbWrite, "directed buffer write");
    #1;
    wb_wr_tb = '0;
  endtask

  task automatic direct_read(logic [7:0] addr);
    @(posedge clk);
    #1;
    wb_rd_tb = '{valid: 1'b1, addr: addr};
    hold_until(OpWbRead, "directed buffer read");
    #1;
    wb_rd_tb = '0;
  endtask

  task automatic pulse(ref bit flag);
    flag = 1'b1;
    run(1);
    #1;
    flag = 1'b0;
  endtask

  // A full buffer of one address at every ring offset: the youngest entry must
  // win wherever the write pointer stands
  task automatic full_ring_reads();
    traffic_on = 1'b0;
    run(OpWatchdog + 20);
    pulse(force_chkpt);
    run(WbDepth + 4);
    for (int unsigned offset = 0; offset < WbDepth; offset++) begin
      for (int unsigned k = 0; k < WbDepth; k++) begin
        direct_write(WbRam, 8'd7, {offset[15:0], k[15:0]});
      end
      direct_read(8'd7);
      direct_read(8'd8);
      pulse(force_err);
      // Move the ring by one committed entry
      direct_write(WbRam, 8'd9, $urandom);
      pulse(force_chkpt);
      run(4);
    end
    traffic_on = 1'b1;
  endtask

  // Give every RAM word a known value through the buffer before the traffic
  task automatic fill_ram();
    for (int unsigned a = 0; a < ResWords; a++) begin
      @(posedge clk);
      #1;
      wb_wr_tb = '{valid: 1'b1, kind: WbRam, addr: 8'(a), data: $urandom};
      force_chkpt = 1'b1;
      hold_until(OpWbWrite, "RAM fill write");
      #1;
      wb_wr_tb = '0;
    end
    force_chkpt = 1'b0;
    run(WbDepth + 4);
    for (int unsigned a = 0; a < ResWords; a++) begin
      if (u_ram.mem_q[a] !== ram_m[a]) fail($sformatf("RAM word %0d not filled", a));
    end
  endtask

  // Setting writes of the sequencer and of the edge unit in each cycle from
  // two before to two after the release's push. Earlier writes land; a
  // sequencer write with or after the push is refused with win_err, and an
  // edge write waits until the window has ended and is then refused.
  task automatic release_write_race();
    phy_wr_t  wr;
    phy_set_t start_set;
    phy_set_t expected;
    bit       edge_writer;
    bit       err_seen;
    traffic_on = 1'b0;
    run(OpWatchdog + 20);
    engine_manual = 1'b1;
    freeze_arm = 1'b1;
    run(4);
    for (int unsigned writer = 0; writer < 2; writer++) begin
      edge_writer = (writer == 1);
      for (int offset = -2; offset <= 2; offset++) begin
        @(posedge clk);
        #1;
        set_ok = 1'b1;
        set_frozen = 1'b0;
        run(4);
        #1;
        if (dirty) fail("dirty before the release case");
        start_set = live;
        wr = random_setting_write();
        expected = (offset < 0) ? merge(start_set, wr) : start_set;
        err_seen = 1'b0;
        for (int i = -2; i <= 2; i++) begin
          @(posedge clk);
          if (win_err) err_seen = 1'b1;
          #1;
          set_frozen = (i >= 0);
          if (i == offset) begin
            if (edge_writer) edge_wr_tb = wr;
            else seq_wr_tb = wr;
          end else if (!(edge_writer && edge_wr_tb.valid && !edge_wr_ready)) begin
            seq_wr_tb  = '0;
            edge_wr_tb = '0;
          end
          if ((i == 1) && (offset < 0)) freeze_arm = 1'b1;
          if (i == 2) force_chkpt = 1'b1;
        end
        @(posedge clk);
        if (win_err) err_seen = 1'b1;
        #1;
        force_chkpt = 1'b0;
        seq_wr_tb = '0;
        if (offset >= 0 && edge_writer && !edge_wr_tb.valid) fail("edge write not held");
        repeat (3) begin
          @(posedge clk);
          if (win_err) err_seen = 1'b1;
        end
        #1;
        if (live !== expected) begin
          fail($sformatf("%s write at %0d: live settings wrong before the release",
                         edge_writer ? "edge" : "sequencer", offset));
        end
        if (offset >= 0 && !edge_writer && !err_seen) fail("frozen sequencer write not refused");
        if (offset >= 0 && edge_writer && err_seen) fail("held edge write raised win_err");
        if (dirty) fail("dirty at the release");

        // Release: a held edge write is taken once the window has ended
        set_ok = 1'b0;
        set_frozen = 1'b0;
        @(posedge clk);
        #1;
        edge_wr_tb = '0;
        run(2);
        #1;
        if (live !== expected) fail("live settings changed at the release");
      end
    end
    engine_manual = 1'b0;
    traffic_on = 1'b1;
  endtask

  task automatic expect_seen(int unsigned count, string what);
    if (count == 0) fail({"never exercised: ", what});
  endtask

  // Assertions wait for the first clock edge. A reset that one of the block's
  // flops makes acts only at that edge when the flop starts at a random value.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  initial begin
    $display("tb_cpt_ctx: NumLanes %0d", NumLanes);
    live_m = '0;
    committed_m = '0;
    model_reset_block();
    // Released resets fall in the update region of time zero, so every flop sees the edge
    rst_n_ext <= 1'b0;
    phy_rst_n_ext <= 1'b0;
    run(3);
    phy_rst_n_ext = 1'b1;
    rst_n_ext = 1'b1;
    @(posedge rst_n);
    fill_ram();
    agents_on = 1'b1;
    traffic_on = 1'b1;

    phase("random traffic");
    run(PhaseCycles);
    phase("block resets in traffic");
    repeat (4) block_reset_in_traffic();
    run(PhaseCycles / 2);
    phase("PHY resets in traffic");
    repeat (3) phy_reset_in_traffic();
    run(PhaseCycles / 2);

    // Few checkpoints on few addresses: the buffer fills and wraps, and reads
    // meet several entries of one address
    phase("hot addresses");
    chkpt_percent = 1;
    addr_pool = 3;
    err_permille = 2;
    run(PhaseCycles);
    chkpt_percent = 6;
    addr_pool = 12;
    err_permille = 0;
    phase("no errors");
    run(PhaseCycles / 2);
    phase("frequent errors");
    err_permille = 20;
    run(PhaseCycles / 2);
    block_reset_in_traffic();
    run(200);
    phase("full ring reads");
    full_ring_reads();
    run(200);
    phase("setting writes around a release");
    release_write_race();
    run(200);
    phase("final drain");
    drain_all();

    expect_seen(n_set_apply, "setting write applied");
    expect_seen(n_set_refused, "setting write refused");
    expect_seen(n_frozen_refused, "setting write refused in a frozen window");
    expect_seen(n_edge_held, "edge setting write held in a frozen window");
    expect_seen(n_release, "window released");
    expect_seen(n_commit, "armed commit");
    expect_seen(n_chkpt_unarmed_dirty, "unarmed checkpoint with trial settings");
    expect_seen(n_restore_change, "restore that changes live");
    expect_seen(n_err_chkpt, "error and checkpoint together");
    expect_seen(n_ram_drain, "RAM drain");
    expect_seen(n_stat_drain, "status drain");
    expect_seen(n_drop_entries, "uncommitted entries dropped");
    expect_seen(n_rd_buf_hit, "read hit in the buffer");
    expect_seen(n_rd_uncommitted_hit, "read hit on an uncommitted entry");
    expect_seen(n_rd_ram, "read from the RAM");
    expect_seen(n_rd_multi, "read hit on several entries");
    expect_seen(n_full, "buffer full");
    expect_seen(n_contention, "sequencer and APB waiting together");
    expect_seen(n_apb_read, "window read");
    expect_seen(n_apb_refused, "window access refused");
    expect_seen(n_ureg, "live code read");

    $display("counts: apply %0d refused %0d commit %0d unarmed %0d restore %0d err+chkpt %0d",
             n_set_apply, n_set_refused, n_commit, n_chkpt_unarmed_dirty, n_restore_change,
             n_err_chkpt);
    $display("counts: frozen refused %0d edge held %0d releases %0d", n_frozen_refused,
             n_edge_held, n_release);
    $display(
      "counts: ram drain %0d stat drain %0d dropped %0d hit %0d uncommitted hit %0d ram %0d",
      n_ram_drain, n_stat_drain, n_drop_entries, n_rd_buf_hit, n_rd_uncommitted_hit, n_rd_ram);
    $display("counts: several hits %0d", n_rd_multi);
    $display("counts: full %0d contention %0d window %0d refused %0d ureg %0d", n_full,
             n_contention, n_apb_read, n_apb_refused, n_ureg);
    $display("cycles %0d", cycle);
    $display("counts: block resets %0d PHY resets %0d first accesses %0d", n_blk_reset,
             n_phy_reset, n_first_access);
    if (errors == 0) begin
      $display("TEST tb_cpt_ctx PASSED");
    end else begin
      $display("TEST tb_cpt_ctx FAILED with %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog for the whole run
  initial begin
    repeat (PhaseCycles * 8 + 20000) @(posedge clk);
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
