// Write buffer in front of the result RAM, and the RAM port.
// Entries sit in a 16-slot ring between the drain, commit and write pointers.
// A checkpoint commits everything accepted up to its cycle, an error drops what
// is not committed, and committed entries leave one per cycle in order. Reads
// from the sequencer see the youngest matching entry before the RAM.

`include "cpt_assert.svh"

module cpt_ctx_wbuf
  import cpt_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  commit_i,
    input  logic                  drop_i,
    input  wb_wr_t                wb_wr_i,
    output logic                  wb_wr_ready_o,
    input  wb_rd_t                wb_rd_i,
    output ureg_rsp_t             wb_rd_rsp_o,
    output logic                  wb_empty_o,
    output stat_wr_t              stat_wr_o,
    input  sub_req_t              res_req_i,
    output sub_rsp_t              res_rsp_o,
    output logic                  ram_en_o,
    output logic                  ram_we_o,
    output logic      [ResAw-1:0] ram_addr_o,
    output logic      [     31:0] ram_wdata_o,
    input  logic      [     31:0] ram_rdata_i
);

  localparam int unsigned SlotW = WbPtrW - 1;
  localparam int unsigned ResWordLsb = 2;

  typedef logic [WbPtrW-1:0] ptr_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [WbDepth-1:0] slot_vec_t;

  typedef struct packed {
    wb_kind_e         kind;
    logic [ResAw-1:0] addr;
    logic [31:0]      data;
  } entry_t;

  typedef enum logic [1:0] {
    RdIdle,
    RdLookup,
    RdRam
  } rd_state_e;

  // Highest set bit as a one-hot vector
  function automatic slot_vec_t highest_one(slot_vec_t vec);
    slot_vec_t onehot;
    logic found;
    onehot = '0;
    found  = 1'b0;
    for (int i = WbDepth - 1; i >= 0; i--) begin
      if (vec[i] && !found) begin
        onehot[i] = 1'b1;
        found = 1'b1;
      end
    end
    return onehot;
  endfunction

  entry_t    [WbDepth-1:0] entry_q;
  ptr_t                    drain_ptr_q;
  ptr_t                    drain_ptr_d;
  ptr_t                    commit_ptr_q;
  ptr_t                    commit_ptr_d;
  ptr_t                    write_ptr_q;
  ptr_t                    write_ptr_d;
  logic                    active_q;
  ptr_t                    fill;
  logic                    full;
  logic                    wr_take;
  slot_vec_t               occupied;

  rd_state_e               rd_state_q;
  rd_state_e               rd_state_d;
  logic      [  ResAw-1:0] rd_addr_q;
  slot_vec_t               rd_match_q;
  slot_vec_t               rd_young_q;
  logic                    rd_ram_q;
  logic                    rd_ram_d;
  slot_vec_t               match;
  slot_vec_t               young_mask;
  logic                    rd_start;
  logic                    rd_hit;
  slot_vec_t               rd_pick;
  logic      [       31:0] rd_entry_data;
  logic                    rsp_valid_q;
  logic                    rsp_valid_d;
  logic      [       31:0] rsp_data_q;
  logic      [       31:0] rsp_data_d;

  logic                    res_bad;
  logic                    res_rsp_q;
  logic                    res_err_q;
  logic                    res_ram_q;

  entry_t                  head;
  logic                    drain_valid;
  logic                    drain_ram;
  logic                    seq_port_req;
  logic                    res_port_req;
  logic                    seq_grant;
  logic                    res_grant;
  logic                    res_last_q;

  // Occupancy and lookup

  assign fill = write_ptr_q - drain_ptr_q;
  assign full = fill[WbPtrW-1];
  assign head = entry_q[drain_ptr_q[SlotW-1:0]];
  assign drain_valid = drain_ptr_q != commit_ptr_q;
  assign drain_ram = drain_valid && head.kind == WbRam;

  always_comb begin
    for (int unsigned i = 0; i < WbDepth; i++) begin
      slot_t offset;
      offset = slot_t'(i) - drain_ptr_q[SlotW-1:0];
      occupied[i] = {1'b0, offset} < fill;
      match[i] = occupied[i] && entry_q[i].kind == WbRam && entry_q[i].addr == wb_rd_i.addr;
      // Slots below the write pointer are younger than the ones above it
      young_mask[i] = slot_t'(i) < write_ptr_q[SlotW-1:0];
    end
  end

  // Entry writes and pointers

  assign wb_wr_ready_o = active_q && !full;
  assign wr_take = wb_wr_i.valid && wb_wr_ready_o;

  always_comb begin
    write_ptr_d  = write_ptr_q;
    commit_ptr_d = commit_ptr_q;
    if (drop_i) begin
      write_ptr_d = commit_ptr_q;
    end else begin
      if (wr_take) begin
        write_ptr_d = write_ptr_q + ptr_t'(1);
      end
      if (commit_i) begin
        commit_ptr_d = write_ptr_d;
      end
    end
    drain_ptr_d = drain_ptr_q + ptr_t'(drain_valid);
  end

  always_ff @(posedge clk_i) begin
    if (wr_take) begin
      entry_q[write_ptr_q[SlotW-1:0]] <= '{
          kind: wb_wr_i.kind,
          addr: wb_wr_i.addr,
          data: wb_wr_i.data
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      drain_ptr_q <= '0;
      commit_ptr_q <= '0;
      write_ptr_q <= '0;
    end else begin
      active_q <= 1'b1;
      drain_ptr_q <= drain_ptr_d;
      commit_ptr_q <= commit_ptr_d;
      write_ptr_q <= write_ptr_d;
    end
  end

  assign wb_empty_o = fill == '0;

  // Status and interrupt entries leave toward the registers
  assign stat_wr_o = '{
          valid: drain_valid && head.kind != WbRam,
          kind: head.kind,
          data: head.data
      };

  // Sequencer reads
  //
  // The lookup registers the match vector, then picks the youngest hit in the
  // next cycle. A RAM read goes out with the lookup when the port is free, so
  // a miss costs no extra cycle then. The sequencer has one request out at a
  // time, so no later write can drain ahead of a read's RAM access.

  assign rd_start = rd_state_q == RdIdle && wb_rd_i.valid && !rsp_valid_q;
  assign rd_hit = |rd_match_q;
  assign rd_pick = |rd_young_q ? highest_one(rd_young_q) : highest_one(rd_match_q);

  always_comb begin
    rd_entry_data = '0;
    for (int unsigned i = 0; i < WbDepth; i++) begin
      rd_entry_data |= {32{rd_pick[i]}} & entry_q[i].data;
    end
  end

  always_comb begin
    rd_state_d = rd_state_q;
    rd_ram_d = 1'b0;
    rsp_valid_d = 1'b0;
    rsp_data_d = rsp_data_q;
    seq_port_req = 1'b0;
    case (rd_state_q)
      RdIdle: begin
        if (rd_start) begin
          seq_port_req = 1'b1;
          rd_ram_d = seq_grant;
          rd_state_d = RdLookup;
        end
      end
      RdLookup: begin
        if (rd_hit) begin
          rsp_valid_d = 1'b1;
          rsp_data_d  = rd_entry_data;
          rd_state_d  = RdIdle;
        end else if (rd_ram_q) begin
          rsp_valid_d = 1'b1;
          rsp_data_d  = ram_rdata_i;
          rd_state_d  = RdIdle;
        end else begin
          seq_port_req = 1'b1;
          if (seq_grant) begin
            rd_state_d = RdRam;
          end
        end
      end
      RdRam: begin
        rsp_valid_d = 1'b1;
        rsp_data_d  = ram_rdata_i;
        rd_state_d  = RdIdle;
      end
      default: begin
        rd_state_d = RdIdle;
      end
    endcase
    // An error cancels the read in flight and its response
    if (drop_i) begin
      rd_state_d  = RdIdle;
      rsp_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_start) begin
      rd_addr_q  <= wb_rd_i.addr;
      rd_match_q <= match;
      rd_young_q <= match & young_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RdIdle;
      rd_ram_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_data_q <= '0;
    end else begin
      rd_state_q <= rd_state_d;
      rd_ram_q <= rd_ram_d;
      rsp_valid_q <= rsp_valid_d;
      rsp_data_q <= rsp_data_d;
    end
  end

  assign wb_rd_rsp_o = '{valid: rsp_valid_q, rdata: rsp_valid_q ? rsp_data_q : '0};

  // APB window reads

  assign res_bad = res_req_i.write || res_req_i.addr[SubAw-1:ResAw+ResWordLsb] != '0 ||
                   res_req_i.addr[ResWordLsb-1:0] != '0;
  assign res_port_req = res_req_i.valid && !res_rsp_q && !res_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_rsp_q <= 1'b0;
      res_err_q <= 1'b0;
      res_ram_q <= 1'b0;
    end else begin
      res_rsp_q <= res_req_i.valid && !res_rsp_q && (res_bad || res_grant);
      res_err_q <= res_bad;
      res_ram_q <= res_grant;
    end
  end

  assign res_rsp_o = '{
          ready: res_rsp_q,
          err: res_rsp_q && res_err_q,
          rdata: res_ram_q ? ram_rdata_i : '0
      };

  // RAM port: drain first, then the two readers in turn

  always_comb begin
    seq_grant = 1'b0;
    res_grant = 1'b0;
    if (!drain_ram) begin
      if (seq_port_req && res_port_req) begin
        seq_grant = res_last_q;
        res_grant = !res_last_q;
      end else begin
        seq_grant = seq_port_req;
        res_grant = res_port_req;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_last_q <= 1'b0;
    end else if (seq_grant || res_grant) begin
      res_last_q <= res_grant;
    end
  end

  always_comb begin
    ram_en_o = drain_ram || seq_grant || res_grant;
    ram_we_o = drain_ram;
    ram_wdata_o = head.data;
    if (drain_ram) begin
      ram_addr_o = head.addr;
    end else if (seq_grant) begin
      ram_addr_o = rd_state_q == RdIdle ? wb_rd_i.addr : rd_addr_q;
    end else begin
      ram_addr_o = res_req_i.addr[ResAw+ResWordLsb-1:ResWordLsb];
    end
  end

  // Assertions

  logic wr_wait;
  logic rd_wait;
  logic res_wait;
  ptr_t drain_next;

  assign wr_wait = wb_wr_i.valid && !wb_wr_ready_o && !drop_i;
  assign rd_wait = wb_rd_i.valid && !wb_rd_rsp_o.valid && !drop_i;
  assign res_wait = res_req_i.valid && !res_rsp_o.ready;
  assign drain_next = drain_ptr_q + ptr_t'(1);

  `CPT_ASSERT(WbNoOverflow, fill <= ptr_t'(WbDepth))
  `CPT_ASSERT(WbCommitInRange, commit_ptr_q - drain_ptr_q <= fill)
  `CPT_ASSERT(WbDropToCommit, drop_i |=> write_ptr_q == commit_ptr_q && $stable(commit_ptr_q))
  `CPT_ASSERT(WbCommitToWrite, commit_i && !drop_i |=> commit_ptr_q == write_ptr_q)
  `CPT_ASSERT(WbDrainStep, drain_ptr_q != commit_ptr_q |=> drain_ptr_q == $past(drain_next))
  `CPT_ASSERT(WbDrainHold, drain_ptr_q == commit_ptr_q |=> $stable(drain_ptr_q))
  `CPT_ASSERT(WbDrainWhenDue, drain_valid |-> ram_we_o || stat_wr_o.valid)
  `CPT_ASSERT(WbRamWriteCommitted, ram_we_o |-> ram_en_o && drain_valid && head.kind == WbRam)
  `CPT_ASSERT(WbNoWriteWhenFull, full |-> !wr_take)
  `CPT_ASSERT(WbNoWriteDuringRead, rd_state_q != RdIdle || wb_rd_i.valid |-> !wb_wr_i.valid)
  `CPT_ASSERT(WbOneGrant, !(seq_grant && res_grant))
  `CPT_ASSERT(WbKindLegal, wb_wr_i.valid |-> wb_wr_i.kind inside {WbRam, WbStatus, WbIrq})
  `CPT_ASSERT(WbWrHeld, wr_wait |=> wb_wr_i.valid && $stable(wb_wr_i))
  `CPT_ASSERT(WbRdHeld, rd_wait |=> wb_rd_i.valid && $stable(wb_rd_i))
  `CPT_ASSERT(ResReqHeld, res_wait |=> res_req_i.valid && $stable(res_req_i))
  `CPT_ASSERT(RdRspAfterRequest, wb_rd_rsp_o.valid |-> $past(rd_state_q != RdIdle))
  `CPT_ASSERT_KNOWN(WbStateKnown, {drain_ptr_q, commit_ptr_q, write_ptr_q, rd_state_q})
  `CPT_ASSERT_KNOWN(WbRamCtrlKnown, {ram_en_o, ram_we_o})
  `CPT_ASSERT(WbRamAddrKnown, ram_en_o |-> !$isunknown(ram_addr_o))
  `CPT_ASSERT_KNOWN(WbStatKnown, stat_wr_o.valid)

  for (genvar i = 0; i < WbDepth; i++) begin : g_entry_kept
    `CPT_ASSERT(
        WbEntryKept,
        occupied[i] && !(wr_take && write_ptr_q[SlotW-1:0] == SlotW'(i)) |=> $stable(entry_q[i]))
  end

  `CPT_COVER(WbFull, full)
  `CPT_COVER(WbReadHit, rd_state_q == RdLookup && rd_hit)
  `CPT_COVER(WbReadMissWait, rd_state_q == RdLookup && !rd_hit && !rd_ram_q)
  `CPT_COVER(WbReadBothWait, seq_port_req && res_port_req && !drain_ram)
  `CPT_COVER(WbDropWithWrite, drop_i && wr_take)

endmodule
