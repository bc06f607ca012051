// Sequencer unit testbench: an instruction-level model predicts every stream

module tb_cpt_seq;

  import cpt_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned MemWords = ResWords;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n = 1'b1;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic                                   rom_en;
  logic        [    RomAw-1:0]            rom_addr;
  logic        [    WordW-1:0]            rom_data;
  logic                                   ovl_en;
  logic        [    OvlAw-1:0]            ovl_addr;
  logic        [    WordW-1:0]            ovl_data;
  logic        [  NumCand-1:0][RomAw-1:0] cam_key;
  cam_result_t [  NumCand-1:0]            cam_result;
  logic                                   swap;
  logic                                   safe;
  cfc_word_t                              cfc_word;
  cfc_exec_t                              cfc_exec;
  err_t                                   err;
  ureg_req_t                              ureg_req;
  ureg_rsp_t                              ureg_rsp;
  phy_wr_t                                phy_wr;
  logic                                   phy_wr_ready;
  logic                                   commit_arm;
  wb_wr_t                                 wb_wr;
  logic                                   wb_wr_ready;
  wb_rd_t                                 wb_rd;
  ureg_rsp_t                              wb_rd_rsp;
  dce_req_t                               dce_req;
  logic                                   dce_ready;
  win_req_t                               win_req;
  win_done_t                              win_done;
  logic                                   edge_start;
  sweep_mode_e                            edge_mode;
  logic                                   track_start;
  logic        [NumEvents-1:0]            events;
  grp_result_t                            grp_result;
  logic                                   halted;
  logic        [      PcW-1:0]            pc;

  cpt_seq dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rom_en_o      (rom_en),
      .rom_addr_o    (rom_addr),
      .rom_data_i    (rom_data),
      .ovl_en_o      (ovl_en),
      .ovl_addr_o    (ovl_addr),
      .ovl_data_i    (ovl_data),
      .cam_key_o     (cam_key),
      .cam_result_i  (cam_result),
      .swap_i        (swap),
      .safe_o        (safe),
      .cfc_word_o    (cfc_word),
      .cfc_exec_o    (cfc_exec),
      .err_i         (err),
      .chkpt_i       (1'b0),
      .ureg_req_o    (ureg_req),
      .ureg_rsp_i    (ureg_rsp),
      .phy_wr_o      (phy_wr),
      .phy_wr_ready_i(phy_wr_ready),
      .commit_arm_o  (commit_arm),
      .wb_wr_o       (wb_wr),
      .wb_wr_ready_i (wb_wr_ready),
      .wb_rd_o       (wb_rd),
      .wb_rd_rsp_i   (wb_rd_rsp),
      .dce_req_o     (dce_req),
      .dce_ready_i   (dce_ready),
      .win_req_o     (win_req),
      .win_done_i    (win_done),
      .edge_start_o  (edge_start),
      .edge_mode_o   (edge_mode),
      .track_start_o (track_start),
      .events_i      (events),
      .grp_result_i  (grp_result),
      .halted_o      (halted),
      .pc_o          (pc)
  );

  // ---------------------------------------------------------------------------
  // Encoders
  // ---------------------------------------------------------------------------

  // Every block here has the same S, so every block end carries one tag. A
  // nonzero flip gives every block end a wrong tag, which the sequencer must
  // pass to the checker unchanged and otherwise ignore.
  localparam logic [15:0] HdrSig = 16'h2222;
  logic [TagW-1:0] tag_flip = '0;

  // Build every WAITE as an idle wait
  bit waite_idle = 1'b0;

  function automatic logic [TagW-1:0] end_tag();
    return HdrSig[TagW-1:0] ^ tag_flip;
  endfunction

  function automatic logic [31:0] par(logic [31:0] w);
    w[31] = 1'b0;
    w[31] = ^w;
    return w;
  endfunction

  function automatic logic [31:0] e_hdr(opcode_e op, logic [15:0] value);
    insn_hdr_t i = '0;
    i.opcode = op;
    i.value  = value;
    return par(i);
  endfunction

  function automatic logic [31:0] e_alu(alu_func_e f, int rd, int rs, int rt);
    insn_alu_t i = '0;
    i.opcode = OpAlu;
    i.func = f;
    i.rd = rd;
    i.rs = rs;
    i.rt = rt;
    return par(i);
  endfunction

  function automatic logic [31:0] e_alui(alu_func_e f, int rd, int rs, logic [13:0] imm);
    insn_alui_t i = '0;
    i.opcode = OpAluI;
    i.func = f;
    i.rd = rd;
    i.rs = rs;
    i.imm = imm;
    return par(i);
  endfunction

  function automatic logic [31:0] e_li(int rd, bit high, logic [15:0] imm);
    insn_li_t i = '0;
    i.opcode = OpLi;
    i.rd = rd;
    i.high = high;
    i.imm = imm;
    return par(i);
  endfunction

  function automatic logic [31:0] e_mov(opcode_e op, int r, space_e sp, logic [11:0] idx);
    insn_mov_t i = '0;
    uaddr_t    ua;
    ua.space = sp;
    ua.index = idx;
    i.opcode = op;
    i.r = r;
    i.uaddr = ua;
    return par(i);
  endfunction

  function automatic logic [31:0] e_ram(opcode_e op, int rd, int rs, int rt, logic [7:0] offset);
    insn_ram_t i = '0;
    i.opcode = op;
    i.rd = rd;
    i.rs = rs;
    i.rt = rt;
    i.offset = offset;
    return par(i);
  endfunction

  function automatic logic [31:0] e_stat(stat_kind_e kind, bit job_end, bit use_reg, int rs,
                                         logic [15:0] imm);
    insn_stat_t i = '0;
    i.opcode = OpStat;
    i.kind = kind;
    i.job_end = job_end;
    i.use_reg = use_reg;
    i.rs = rs;
    i.imm = imm;
    return par(i);
  endfunction

  function automatic logic [31:0] e_mrs(bit use_reg, int mr, int rs, logic [13:0] value);
    insn_mrs_t i = '0;
    i.opcode = OpMrs;
    i.use_reg = use_reg;
    i.mr = mr;
    i.rs = rs;
    i.value = value;
    return par(i);
  endfunction

  function automatic logic [31:0] e_dcmd(int kind, int bank, int rs);
    insn_dcmd_t i = '0;
    i.opcode = OpDcmd;
    i.kind = dcmd_kind_e'(kind);
    i.bank = bank;
    i.rs = rs;
    return par(i);
  endfunction

  function automatic logic [31:0] e_grp(grp_kind_e kind, bit use_reg, int rs, int bank,
                                        logic [7:0] count);
    insn_grp_t i = '0;
    i.opcode = OpGroup;
    i.kind = kind;
    i.use_reg = use_reg;
    i.rs = rs;
    i.bank = bank;
    i.count = count;
    return par(i);
  endfunction

  function automatic logic [31:0] e_loop(int lc, bit use_reg, int rs, logic [15:0] imm);
    insn_loop_t i = '0;
    i.opcode = OpLoop;
    i.lc = lc;
    i.use_reg = use_reg;
    i.rs = rs;
    i.imm = imm;
    return par(i);
  endfunction

  function automatic logic [31:0] e_op(opcode_e op);
    insn_end_t i = '0;
    i.opcode = op;
    if (is_tagged(op)) i.tag = end_tag();
    return par(i);
  endfunction

  function automatic logic [31:0] e_sweep(sweep_mode_e mode);
    insn_sweep_t i = '0;
    i.opcode = OpSweep;
    i.mode   = mode;
    return par(i);
  endfunction

  function automatic logic [31:0] e_br(opcode_e op, int cond, int lc, logic [11:0] target);
    insn_br_t i = '0;
    i.opcode = op;
    i.cond = cond;
    i.lc = lc;
    i.tag = end_tag();
    i.target = target;
    return par(i);
  endfunction

  function automatic logic [31:0] e_waitt(bit use_reg, int rs, logic [20:0] imm);
    insn_waitt_t i = '0;
    i.opcode = OpWaitTimer;
    i.use_reg = use_reg;
    i.rs = rs;
    i.imm = imm;
    return par(i);
  endfunction

  function automatic logic [31:0] e_waite(logic [7:0] mask, bit idle = 1'b0);
    insn_waite_t i = '0;
    i.opcode = OpWaitEvent;
    i.idle = idle || waite_idle;
    i.tag = end_tag();
    i.mask = mask;
    return par(i);
  endfunction

  function automatic logic [31:0] e_wreq(win_kind_e kind, bit use_reg, int rs, logic [15:0] bound);
    insn_wreq_t i = '0;
    i.opcode = OpWinReq;
    i.kind = kind;
    i.use_reg = use_reg;
    i.rs = rs;
    i.bound = bound;
    return par(i);
  endfunction

  // ---------------------------------------------------------------------------
  // Program images and a two-pass assembler
  // ---------------------------------------------------------------------------

  logic        [31:0] rom_img   [RomWords];
  logic        [31:0] ovl_img   [       2] [  OvlWords];
  cam_entry_t         cam_img   [       2] [CamEntries];
  logic               bank_q;
  int unsigned        loc;
  int unsigned        pass_no;
  bit                 emit_bank;
  int unsigned        labels    [string];

  function automatic void org(int unsigned address);
    loc = address;
  endfunction

  function automatic void emit(logic [31:0] w);
    if (loc < OvlBase) begin
      rom_img[loc] = w;
    end else if (loc <= OvlLimit) begin
      ovl_img[emit_bank][loc-OvlBase] = w;
    end else begin
      $fatal(1, "emit outside the windows at %0h", loc);
    end
    loc++;
  endfunction

  function automatic void label(string name);
    labels[name] = loc;
  endfunction

  function automatic logic [11:0] L(string name);
    if (labels.exists(name)) return 12'(labels[name]);
    if (pass_no == 2) $fatal(1, "undefined label %s", name);
    return 12'h000;
  endfunction

  function automatic void hdr();
    emit(e_hdr(OpSigD, 16'h1111));
    emit(e_hdr(OpSigS, HdrSig));
    emit(e_hdr(OpSigA, 16'h3333));
  endfunction

  function automatic void cam_set(bit bank, int entry, logic [10:0] rom_address,
                                  logic [8:0] ovl_offset, logic [7:0] blk_offset, logic [15:0] sig);
    cam_img[bank][entry] = '{
        valid: 1'b1,
        rom_addr: rom_address,
        ovl_offset: ovl_offset,
        blk_offset: blk_offset,
        src_sig: sig
    };
  endfunction

  // Overlay bank 0 is active at the start of a run; a swap makes bank 1 active
  function automatic void clear_images();
    emit_bank = 1'b0;
    for (int i = 0; i < RomWords; i++) rom_img[i] = '0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < OvlWords; i++) ovl_img[b][i] = '0;
      for (int i = 0; i < CamEntries; i++) cam_img[b][i] = '0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ROM, overlay and CAM models
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rom_en) rom_data <= rom_img[rom_addr];
    if (ovl_en) ovl_data <= ovl_img[bank_q][ovl_addr];
  end

  always_comb begin
    for (int c = 0; c < NumCand; c++) begin
      cam_result[c] = '0;
      for (int e = 0; e < CamEntries; e++) begin
        if (cam_img[bank_q][e].valid && (cam_img[bank_q][e].rom_addr == cam_key[c])) begin
          cam_result[c] = '{
              hit: 1'b1,
              ovl_offset: cam_img[bank_q][e].ovl_offset,
              blk_offset: cam_img[bank_q][e].blk_offset,
              src_sig: cam_img[bank_q][e].src_sig
          };
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream formatting, shared by the monitors and the model
  // ---------------------------------------------------------------------------

  typedef enum int {
    SWord,
    SBlk,
    SWbWr,
    SWbRd,
    SDce,
    SPhy,
    SUreg,
    SMisc,
    NumStreams
  } stream_e;

  string exp_q[NumStreams][$];
  string obs_q[NumStreams][$];

  function automatic string f_word(logic [11:0] p, logic [31:0] w, bit r, logic [7:0] o,
                                   logic [15:0] s);
    return $sformatf("pc=%03h w=%08h redirect=%0d off=%02h sig=%04h", p, w, r, o, s);
  endfunction

  function automatic string f_blk(logic [11:0] p, bit taken, bit call, bit ret, int depth);
    return $sformatf("pc=%03h taken=%0d call=%0d ret=%0d depth=%0d", p, taken, call, ret, depth);
  endfunction

  function automatic string f_wbwr(wb_kind_e kind, logic [7:0] addr, logic [31:0] data,
                                   bit job_end);
    return $sformatf("kind=%0d addr=%02h data=%08h job_end=%0d", kind, addr, data, job_end);
  endfunction

  function automatic string f_wbrd(logic [7:0] addr, logic [31:0] data);
    return $sformatf("addr=%02h data=%08h", addr, data);
  endfunction

  function automatic string f_dce(dce_op_e op, logic [2:0] mr, logic [3:0] bank, logic [17:0] arg);
    return $sformatf("op=%0d mr=%0d bank=%0d arg=%05h", op, mr, bank, arg);
  endfunction

  function automatic string f_phy(phy_mask_t mask, code_t code);
    return $sformatf("mask=%h code=%02h", mask, code);
  endfunction

  function automatic string f_ureg(bit write, uaddr_t addr, logic [31:0] data);
    return
        $sformatf("write=%0d space=%0d index=%03h data=%08h", write, addr.space, addr.index, data);
  endfunction

  // Unit register read data, a fixed function of the address
  function automatic logic [31:0] ureg_data(uaddr_t addr);
    return {16'hBE00 ^ 16'(addr), 16'(addr)};
  endfunction

  function automatic logic [31:0] mem_init(int a);
    return 32'hC0DE0000 ^ (32'(a) * 32'h00010101);
  endfunction

  // ---------------------------------------------------------------------------
  // Environment schedule, produced by the model and consumed by the stubs
  // ---------------------------------------------------------------------------

  logic [ 7:0] wait_events                                    [        $];
  logic [ 7:0] late_events                                    [        $];
  bit          wait_swap                                      [        $];
  bit          win_grant                                      [        $];
  bit          cap_all_q                                      [        $];
  bit          cap_any_q                                      [        $];
  int          ready_pct;

  // WAITT lengths in execution order, produced by the model
  int          waitt_exp                                      [        $];

  // ---------------------------------------------------------------------------
  // Instruction-level model
  // ---------------------------------------------------------------------------

  logic [31:0] m_regs                                         [  NumRegs];
  logic [ 4:0] m_flags;  // grant, cap_any, cap_all, neg, zero
  logic [15:0] m_loops                                        [ NumLoops];
  logic [11:0] m_stack                                        [CallDepth];
  int          m_depth;
  logic [ 7:0] m_pending;
  logic [ 7:0] m_events;
  int          m_writes;
  logic [31:0] m_mem                                          [ MemWords];
  logic [31:0] tb_mem                                         [ MemWords];
  bit          m_bank;

  function automatic void model_reset();
    for (int i = 0; i < NumRegs; i++) m_regs[i] = '0;
    for (int i = 0; i < NumLoops; i++) m_loops[i] = '0;
    for (int i = 0; i < CallDepth; i++) m_stack[i] = '0;
    m_flags   = '0;
    m_depth   = 0;
    m_pending = '0;
    m_events  = '0;
    m_writes  = 0;
  endfunction

  function automatic logic [31:0] m_fetch(logic [11:0] p);
    if (p < 12'h800) return rom_img[p];
    if (p <= 12'h9FF) return ovl_img[m_bank][p-12'h800];
    return '0;
  endfunction

  // Where a transfer to p lands, and the tag of a mid-block redirect
  function automatic void m_land(input logic [11:0] p, output logic [11:0] dest, output bit r,
                                 output logic [7:0] o, output logic [15:0] s);
    dest = p;
    r = 1'b0;
    o = '0;
    s = '0;
    if (p < 12'h800) begin
      for (int e = 0; e < CamEntries; e++) begin
        if (cam_img[m_bank][e].valid && cam_img[m_bank][e].rom_addr == p[10:0]) begin
          dest = 12'h800 + 12'(cam_img[m_bank][e].ovl_offset);
          if (cam_img[m_bank][e].blk_offset != 0) begin
            r = 1'b1;
            o = cam_img[m_bank][e].blk_offset;
            s = cam_img[m_bank][e].src_sig;
          end
        end
      end
    end
  endfunction

  function automatic logic [31:0] m_alu(int f, logic [31:0] a, logic [31:0] b, output bit zero,
                                        output bit neg);
    logic [31:0] r;
    bit lt;
    lt = $signed(a) < $signed(b);
    case (f)
      0: r = a + b;
      1, 8: r = a - b;
      2: r = a & b;
      3: r = a | b;
      4: r = a ^ b;
      5: r = a << b[4:0];
      6: r = a >> b[4:0];
      7: r = a;
      9: r = lt ? a : b;
      10: r = lt ? b : a;
      default: r = '0;
    endcase
    zero = (r == 0);
    neg  = (f == 1 || f == 8) ? lt : r[31];
    return r;
  endfunction

  function automatic void m_write(wb_kind_e kind, logic [7:0] addr, logic [31:0] data, bit job_end,
                                  logic [11:0] p);
    if (m_writes < BlockWriteLimit) begin
      m_writes++;
      exp_q[SWbWr].push_back(f_wbwr(kind, addr, data, job_end));
      if (kind == WbRam) m_mem[addr] = data;
    end else begin
      exp_q[SMisc].push_back($sformatf("overflow pc=%03h", p));
    end
  endfunction

  function automatic void m_dce(dce_op_e op, logic [2:0] mr, logic [3:0] bank, logic [17:0] arg);
    exp_q[SDce].push_back(f_dce(op, mr, bank, arg));
  endfunction

  // Runs from start until HALT or the step limit
  function automatic void model_run(logic [11:0] start, int max_steps,
                                    logic [11:0] stop_before = 12'hFFF,
                                    logic [11:0] stop_after = 12'hFFF);
    logic [11:0] p;
    bit          r;
    logic [ 7:0] o;
    logic [15:0] s;
    int          waite_no = 0;
    int          wreq_no = 0;
    int          grp_no = 0;

    p = start;
    r = 0;
    o = '0;
    s = '0;
    for (int step = 0; step < max_steps; step++) begin
      logic        [31:0] w;
      insn_t              i;
      insn_alu_t          ialu;
      insn_alui_t         ialui;
      insn_li_t           ili;
      insn_mov_t          imov;
      insn_ram_t          iram;
      insn_stat_t         istat;
      insn_mrs_t          imrs;
      insn_dcmd_t         idcmd;
      insn_grp_t          igrp;
      insn_loop_t         iloop;
      insn_br_t           ibr;
      insn_waite_t        iwaite;
      insn_wreq_t         iwreq;
      insn_waitt_t        iwaitt;
      insn_sweep_t        isweep;
      uaddr_t             ua;
      phy_index_t         pidx;
      logic        [11:0] seq_p;
      bit                 seq_r;
      logic        [ 7:0] seq_o;
      logic        [15:0] seq_s;
      logic        [11:0] nxt;
      bit                 taken;
      logic        [31:0] ra;
      logic        [31:0] rb;
      bit                 zero;
      bit                 neg;

      if (p == stop_before) return;
      w = m_fetch(p);
      i = insn_t'(w);
      ialu = insn_alu_t'(w);
      ialui = insn_alui_t'(w);
      ili = insn_li_t'(w);
      imov = insn_mov_t'(w);
      iram = insn_ram_t'(w);
      istat = insn_stat_t'(w);
      imrs = insn_mrs_t'(w);
      idcmd = insn_dcmd_t'(w);
      igrp = insn_grp_t'(w);
      iloop = insn_loop_t'(w);
      ibr = insn_br_t'(w);
      iwaite = insn_waite_t'(w);
      iwreq = insn_wreq_t'(w);
      iwaitt = insn_waitt_t'(w);
      isweep = insn_sweep_t'(w);
      ua = uaddr_t'(w[15:0]);
      pidx = phy_index_t'(w[11:0]);
      exp_q[SWord].push_back(f_word(p, w, r, o, s));
      if (p == stop_after && i.opcode != OpWaitEvent) return;
      m_land(p + 12'd1, seq_p, seq_r, seq_o, seq_s);
      nxt   = 'x;
      taken = 0;

      if (^w !== 1'b0 || i.opcode inside {OpIllegal0, OpIllegal14, OpIllegal15, OpIllegal16}) begin
        p = seq_p;
        r = seq_r;
        o = seq_o;
        s = seq_s;
        continue;
      end

      case (i.opcode)
        OpSigA: m_writes = 0;

        OpAlu, OpAluI: begin
          int          f;
          logic [31:0] res;
          ra = m_regs[ialu.rs];
          if (i.opcode == OpAlu) begin
            rb = m_regs[ialu.rt];
            f  = ialu.func;
          end else begin
            rb = 32'(ialui.imm);
            f  = ialui.func;
          end
          res = m_alu(f, ra, rb, zero, neg);
          if (f != 8) m_regs[ialu.rd] = res;
          if (f != 7) begin
            m_flags[0] = zero;
            m_flags[1] = neg;
          end
        end

        OpLi: begin
          if (ili.high) m_regs[ili.rd][31:16] = ili.imm;
          else m_regs[ili.rd] = 32'(ili.imm);
        end

        OpMovR: begin
          if (ua.space == SpaceSeq) begin
            logic [31:0] v = '0;
            case (ua.index)
              12'h000: v = 32'(m_events);
              12'h001: v = 32'(m_flags);
              12'h004, 12'h005, 12'h006, 12'h007: v = 32'(m_loops[ua.index-4]);
              12'h008: v = 32'(m_depth);
              default: v = '0;
            endcase
            m_regs[imov.r] = v;
          end else begin
            exp_q[SUreg].push_back(f_ureg(0, ua, '0));
            m_regs[imov.r] = ureg_data(ua);
          end
        end

        OpMovW: begin
          ra = m_regs[imov.r];
          if (ua.space == SpaceSeq) begin
            case (ua.index)
              12'h000: m_events = ra[7:0];
              12'h001: m_flags = ra[4:0];
              12'h004, 12'h005, 12'h006, 12'h007: m_loops[ua.index-4] = ra[15:0];
              default: ;
            endcase
          end else if (ua.space == SpacePhy) begin
            phy_mask_t m = '0;
            logic [MaxBits-1:0] bits = '0;
            logic [MaxLanes-1:0] lanes = '0;
            case (pidx.sel)
              SelAll: begin
                bits  = '1;
                lanes = '1;
              end
              SelOne: begin
                if (pidx.index < MaxBits) bits[pidx.index] = 1'b1;
                if (pidx.index < MaxLanes) lanes[pidx.index] = 1'b1;
              end
              SelLane: begin
                if (pidx.index < MaxLanes) begin
                  bits[pidx.index*8+:8] = 8'hFF;
                  lanes[pidx.index] = 1'b1;
                end
              end
              default: ;
            endcase
            case (pidx.cls)
              PhyRdDq:   m.rd_dq = bits;
              PhyWrDq:   m.wr_dq = bits;
              PhyWrDqs:  m.wr_dqs = lanes;
              PhyRdGate: m.rd_gate = lanes;
              PhyRdVref: m.rd_vref = lanes;
              default:   ;
            endcase
            exp_q[SPhy].push_back(f_phy(m, ra[5:0]));
          end else begin
            exp_q[SUreg].push_back(f_ureg(1, ua, ra));
          end
        end

        OpRamRd: begin
          logic [7:0] addr = m_regs[iram.rs][7:0] + iram.offset;
          exp_q[SWbRd].push_back(f_wbrd(addr, m_mem[addr]));
          m_regs[iram.rd] = m_mem[addr];
        end

        OpRamWr: begin
          m_write(WbRam, m_regs[iram.rs][7:0] + iram.offset, m_regs[iram.rt], 0, p);
        end

        OpStat: begin
          m_write(istat.kind == StatIrq ? WbIrq : WbStatus, 8'h00,
                  istat.use_reg ? m_regs[istat.rs] : 32'(istat.imm), istat.job_end, p);
        end

        OpMrs: begin
          m_dce(DceMrs, imrs.mr, 4'd0, 18'(imrs.use_reg ? m_regs[imrs.rs][13:0] : imrs.value));
        end

        OpDcmd: begin
          case (int'(idcmd.kind))
            0: m_dce(DceAct, 3'd0, idcmd.bank, m_regs[idcmd.rs][17:0]);
            1: m_dce(DcePre, 3'd0, idcmd.bank, '0);
            2: m_dce(DcePreAll, 3'd0, idcmd.bank, '0);
            3: m_dce(DceRef, 3'd0, idcmd.bank, '0);
            4: m_dce(DceHoldSet, 3'd0, idcmd.bank, '0);
            5: m_dce(DceHoldClr, 3'd0, idcmd.bank, '0);
            default: ;
          endcase
        end

        OpGroup: begin
          dce_op_e op;
          case (igrp.kind)
            GrpRead:  op = DceGrpRd;
            GrpWrite: op = DceGrpWr;
            GrpMpr:   op = DceGrpMpr;
            default:  op = DceGrpLvl;
          endcase
          m_dce(op, 3'd0, igrp.bank, 18'(igrp.use_reg ? m_regs[igrp.rs][7:0] : igrp.count));
          if (grp_no >= cap_all_q.size()) begin
            cap_all_q.push_back($urandom_range(0, 1));
            cap_any_q.push_back($urandom_range(0, 1));
          end
          m_flags[2] = cap_all_q[grp_no];
          m_flags[3] = cap_any_q[grp_no];
          m_pending[EvGroup] = 1'b1;
          grp_no++;
        end

        OpLoop: begin
          m_loops[iloop.lc] = iloop.use_reg ? m_regs[iloop.rs][15:0] : iloop.imm;
        end

        OpSetCommit: exp_q[SMisc].push_back("commit_arm");
        OpWinRel: m_dce(DceRelease, 3'd0, 4'd0, '0);
        OpSweep: begin
          exp_q[SMisc].push_back($sformatf("edge_start mode=%0d", isweep.mode));
        end
        OpTrack: exp_q[SMisc].push_back("track_start");

        OpHalt: begin
          exp_q[SBlk].push_back(f_blk(p, 0, 0, 0, m_depth));
          return;
        end

        OpJmp, OpBr, OpBrLoop, OpCall, OpRet: begin
          bit call = 0;
          bit ret = 0;
          nxt = ibr.target;
          case (i.opcode)
            OpJmp: taken = 1;
            OpBr: begin
              case (int'(ibr.cond))
                0: taken = m_flags[0];
                1: taken = !m_flags[0];
                2: taken = m_flags[1];
                3: taken = !m_flags[1];
                4: taken = m_flags[2];
                5: taken = !m_flags[2];
                6: taken = m_flags[3];
                7: taken = !m_flags[3];
                8: taken = m_flags[4];
                9: taken = !m_flags[4];
                default: taken = 0;
              endcase
            end
            OpBrLoop: begin
              m_loops[ibr.lc] = m_loops[ibr.lc] - 16'd1;
              taken = (m_loops[ibr.lc] != 0);
            end
            OpCall: begin
              taken = 1;
              call  = 1;
              if (m_depth < CallDepth) begin
                m_stack[m_depth] = p + 12'd1;
                m_depth++;
              end
            end
            default: begin
              taken = 1;
              ret   = 1;
              nxt   = m_stack[m_depth==0?0 : m_depth-1];
              if (m_depth > 0) m_depth--;
            end
          endcase
          exp_q[SBlk].push_back(f_blk(p, taken, call, ret, m_depth));
        end

        OpWaitTimer: begin
          int n = iwaitt.use_reg ? int'(m_regs[iwaitt.rs][23:0]) : int'(iwaitt.imm);
          exp_q[SBlk].push_back(f_blk(p, 0, 0, 0, m_depth));
          waitt_exp.push_back((n < 2) ? 2 : n);
        end

        OpWaitEvent: begin
          exp_q[SBlk].push_back(f_blk(p, 0, 0, 0, m_depth));
          if (p == stop_after) return;
          if (waite_no >= wait_events.size()) begin
            // Deliver a random part of the mask unless pending events end it
            logic [7:0] ev = '0;
            if ((m_pending & iwaite.mask) == 0) begin
              while ((ev & iwaite.mask) == 0) ev = 8'($urandom()) & iwaite.mask;
            end
            wait_events.push_back(ev);
            late_events.push_back('0);
            wait_swap.push_back(0);
          end
          if (wait_swap[waite_no]) begin
            m_bank = !m_bank;
            m_pending[EvSwap] = 1'b1;
            m_land(p + 12'd1, seq_p, seq_r, seq_o, seq_s);
          end
          m_pending |= wait_events[waite_no];
          if ((m_pending & iwaite.mask) == 0) begin
            $fatal(1, "model: WAITE at %03h would never end", p);
          end
          // The wait takes the lowest-numbered pending event of its mask
          m_events  = m_pending & iwaite.mask;
          m_events  = m_events & (~m_events + 8'd1);
          m_pending = (m_pending & ~m_events) | late_events[waite_no];
          waite_no++;
        end

        OpWinReq: begin
          exp_q[SBlk].push_back(f_blk(p, 0, 0, 0, m_depth));
          exp_q[SMisc].push_back($sformatf(
                                 "win_req kind=%0d bound=%04h",
                                 iwreq.kind,
                                 iwreq.use_reg ? m_regs[iwreq.rs][15:0] : iwreq.bound
                                 ));
          if (wreq_no >= win_grant.size()) win_grant.push_back($urandom_range(0, 1));
          m_flags[4] = win_grant[wreq_no];
          wreq_no++;
        end

        default: ;
      endcase

      if (taken) begin
        m_land(nxt, p, r, o, s);
      end else begin
        p = seq_p;
        r = seq_r;
        o = seq_o;
        s = seq_s;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stub units
  // ---------------------------------------------------------------------------

  logic       err_drive = 1'b0;
  logic       dce_block = 1'b0;
  logic [7:0] ev_wait;
  logic [7:0] ev_late;
  logic [7:0] ev_test = '0;
  logic       swap_arm;
  logic       grp_pulse;

  assign err  = '{valid: err_drive, cls: err_drive ? ErrAbort : ErrNone};
  assign swap = swap_arm && safe;
  always_comb begin
    events = ev_wait | ev_late | ev_test;
    events[EvSwap] = events[EvSwap] | swap;
    events[EvGroup] = events[EvGroup] | grp_result.valid;
  end

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // The stubs forget everything on reset and on an error, like the units do
  logic stub_clear;
  assign stub_clear = !rst_n || err.valid;

  always @(posedge clk) begin
    if (swap) bank_q <= !bank_q;
  end

  // Ready signals with random backpressure
  always @(posedge clk) begin
    phy_wr_ready <= chance(ready_pct);
    wb_wr_ready <= chance(ready_pct);
    dce_ready <= chance(ready_pct) && !dce_block;
  end

  // Write buffer and result RAM
  logic rd_busy;
  int   rd_delay;

  always @(posedge clk) begin
    wb_rd_rsp <= '0;
    if (stub_clear) begin
      rd_busy <= 1'b0;
    end else begin
      if (wb_wr.valid && wb_wr_ready && wb_wr.kind == WbRam) tb_mem[wb_wr.addr] <= wb_wr.data;
      if (wb_rd.valid && !wb_rd_rsp.valid) begin
        if (!rd_busy) begin
          rd_busy  <= 1'b1;
          rd_delay <= $urandom_range(0, 3);
        end else if (rd_delay == 0) begin
          wb_rd_rsp <= '{valid: 1'b1, rdata: tb_mem[wb_rd.addr]};
          rd_busy   <= 1'b0;
        end else begin
          rd_delay <= rd_delay - 1;
        end
      end
    end
  end

  // Unit registers answer in the next cycle
  always @(posedge clk) begin
    ureg_rsp <= '0;
    if (!stub_clear && ureg_req.valid && !ureg_req.write) begin
      ureg_rsp <= '{valid: 1'b1, rdata: ureg_data(ureg_req.addr)};
    end
  end

  // Window requests
  int win_no;
  int win_delay;
  bit win_busy;

  always @(posedge clk) begin
    win_done <= '0;
    if (stub_clear) begin
      win_busy <= 1'b0;
    end else if (win_req.valid) begin
      win_busy  <= 1'b1;
      win_delay <= $urandom_range(0, 12);
    end else if (win_busy) begin
      if (win_delay == 0) begin
        win_done <= '{valid: 1'b1, granted: (win_no < win_grant.size()) ? win_grant[win_no] : 1};
        win_no   <= win_no + 1;
        win_busy <= 1'b0;
      end else begin
        win_delay <= win_delay - 1;
      end
    end
  end

  // Capture results after each group
  int grp_due[$];
  int grp_no;
  int cycle;

  always @(posedge clk) begin
    grp_result <= '0;
    if (stub_clear) begin
      grp_due.delete();
    end else begin
      if (dce_req.valid && dce_ready &&
          dce_req.op inside {DceGrpRd, DceGrpWr, DceGrpMpr, DceGrpLvl}) begin
        grp_due.push_back(cycle + $urandom_range(1, 8));
      end
      if (grp_due.size() > 0 && grp_due[0] <= cycle) begin
        void'(grp_due.pop_front());
        grp_result.valid <= 1'b1;
        grp_result.all_pass <= (grp_no < cap_all_q.size()) ? cap_all_q[grp_no] : 1'b0;
        grp_result.any_pass <= (grp_no < cap_any_q.size()) ? cap_any_q[grp_no] : 1'b0;
        grp_no <= grp_no + 1;
      end
    end
  end

  // Events for WAITE: the model's schedule, after a random delay
  typedef enum int {
    EvIdle,
    EvSwapWait,
    EvDelay,
    EvLate
  } ev_state_e;

  ev_state_e        ev_state;
  int               ev_no;
  int               ev_cur;
  int               ev_delay;
  logic      [31:0] exec_word;
  insn_t            exec_insn;

  assign exec_insn = insn_t'(exec_word);

  always @(posedge clk) begin
    ev_wait <= '0;
    ev_late <= '0;
    if (stub_clear) begin
      ev_state <= EvIdle;
      swap_arm <= 1'b0;
    end else begin
      unique case (ev_state)
        EvIdle: begin
          if (cfc_exec.wait_begin && exec_insn.opcode == OpWaitEvent) begin
            ev_cur <= ev_no;
            ev_no <= ev_no + 1;
            ev_delay <= $urandom_range(1, 6);
            if (ev_no < wait_swap.size() && wait_swap[ev_no]) begin
              swap_arm <= 1'b1;
              ev_state <= EvSwapWait;
            end else if (ev_no < wait_events.size() && wait_events[ev_no] != 0) begin
              ev_state <= EvDelay;
            end
          end
        end
        EvSwapWait: begin
          if (swap) begin
            swap_arm <= 1'b0;
            ev_state <= EvDelay;
          end
        end
        EvDelay: begin
          if (ev_delay == 0) begin
            ev_wait <= (ev_cur < wait_events.size()) ? wait_events[ev_cur] : '0;
            ev_state <= (ev_cur < wait_events.size() && wait_events[ev_cur] != 0) ? EvLate : EvIdle;
          end else begin
            ev_delay <= ev_delay - 1;
          end
        end
        EvLate: begin
          ev_late  <= late_events[ev_cur];
          ev_state <= EvIdle;
        end
        default: ev_state <= EvIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors and cycle checks
  // ---------------------------------------------------------------------------

  int errors;
  int taken_age;

  // Tag view of the word handed to the checker
  insn_end_t word_end;
  assign word_end = insn_end_t'(cfc_word.word);

  int waitt_begin;
  int waitt_len;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      taken_age <= 0;
      waitt_len <= 0;
    end else begin
      if (cfc_word.valid) begin
        obs_q[SWord].push_back(f_word(
                               cfc_word.pc,
                               cfc_word.word,
                               cfc_word.redirect,
                               cfc_word.redirect_offset,
                               cfc_word.redirect_sig
                               ));
        exec_word <= cfc_word.word;
      end
      if (cfc_exec.blk_end) begin
        obs_q[SBlk].push_back(
            f_blk(cfc_exec.pc, cfc_exec.taken, cfc_exec.call, cfc_exec.ret, cfc_exec.depth));
      end
      if (wb_wr.valid && wb_wr_ready) begin
        obs_q[SWbWr].push_back(f_wbwr(wb_wr.kind, wb_wr.addr, wb_wr.data, cfc_exec.job_end));
        if (!cfc_exec.buf_write) tb_error("buf_write missing for an accepted write");
      end
      if (wb_rd.valid && wb_rd_rsp.valid) begin
        obs_q[SWbRd].push_back(f_wbrd(wb_rd.addr, wb_rd_rsp.rdata));
      end
      if (dce_req.valid && dce_ready) begin
        obs_q[SDce].push_back(f_dce(dce_req.op, dce_req.mr, dce_req.bank, dce_req.arg));
      end
      if (phy_wr.valid && phy_wr_ready) begin
        obs_q[SPhy].push_back(f_phy(phy_wr.mask, phy_wr.value.rd_vref[0]));
        if (phy_wr.value !== {($bits(phy_set_t) / DelayW) {phy_wr.value.rd_vref[0]}}) begin
          tb_error("setting write value is not one code replicated");
        end
      end
      if (ureg_req.valid) begin
        obs_q[SUreg].push_back(
            f_ureg(ureg_req.write, ureg_req.addr, ureg_req.write ? ureg_req.wdata : '0));
      end
      if (commit_arm) obs_q[SMisc].push_back("commit_arm");
      if (commit_arm != cfc_exec.commit_arm) tb_error("commit_arm differs from the event");
      if (edge_start) obs_q[SMisc].push_back($sformatf("edge_start mode=%0d", edge_mode));
      if (track_start) obs_q[SMisc].push_back("track_start");
      if (win_req.valid) begin
        obs_q[SMisc].push_back($sformatf("win_req kind=%0d bound=%04h", win_req.kind, win_req.bound
                               ));
      end
      if (cfc_exec.buf_overflow) begin
        obs_q[SMisc].push_back($sformatf("overflow pc=%03h", cfc_exec.pc));
      end

      // A taken branch costs exactly two bubbles
      if (taken_age == 1 && cfc_word.valid) tb_error("word handed over one cycle after a branch");
      if (taken_age == 2 && !cfc_word.valid && !err.valid) begin
        tb_error("branch target not handed over two cycles after the branch");
      end
      if (err.valid) begin
        taken_age <= 0;
      end else if (cfc_exec.taken) begin
        taken_age <= 1;
      end else begin
        taken_age <= (taken_age == 1) ? 2 : 0;
      end

      // WAITT n stays in execute for n cycles, at least two, with n from the
      // immediate or the register as the model saw it
      if (cfc_exec.wait_begin && exec_insn.opcode == OpWaitTimer) begin
        waitt_begin <= cycle;
        if (waitt_exp.size() > 0) begin
          waitt_len <= waitt_exp.pop_front();
        end else begin
          tb_error("WAITT that the model did not execute");
          waitt_len <= 0;
        end
      end
      if (cfc_exec.wait_end && exec_insn.opcode == OpWaitTimer && waitt_len > 0) begin
        if (cycle - waitt_begin != waitt_len - 1) begin
          tb_error($sformatf("WAITT %0d took %0d cycles", waitt_len, cycle - waitt_begin + 1));
        end
        waitt_len <= 0;
      end

      // Every hand-built block end carries the tag its program was given
      if (cfc_word.valid && (^cfc_word.word == 1'b0) && is_tagged(word_end.opcode) &&
          (word_end.tag != end_tag())) begin
        tb_error($sformatf("block end at %03h with tag %02h", cfc_word.pc, word_end.tag));
      end

      // Only a WAITE without the idle bit has a bounded wait
      if (cfc_exec.bounded_wait != ((cfc_exec.waiting || cfc_exec.wait_end) &&
                                    (exec_insn.opcode == OpWaitEvent) && !exec_word[25])) begin
        tb_error("bounded_wait differs from the WAITE in execute");
      end

      // The safe point is the idle wait
      if (safe && !(cfc_exec.waiting && exec_insn.opcode == OpWaitEvent &&
                    cfc_exec.depth == 0 && cfc_exec.pc < 12'h800)) begin
        tb_error("safe outside an idle WAITE");
      end
      if (cfc_exec.depth > CallDepth) tb_error("call depth above four");
      if (pc != cfc_exec.pc) tb_error("status PC differs from the execute PC");
    end
  end

  function automatic void tb_error(string msg);
    errors++;
    $error("[%0t] %s", $time, msg);
  endfunction

  // Nothing leaves the sequencer while it is in reset
  always @(posedge clk) begin
    if (!rst_n && (rom_en !== 1'b0 && rom_addr !== ResetVector[RomAw-1:0] ||
                   phy_wr.valid || wb_wr.valid || wb_rd.valid || dce_req.valid ||
                   ureg_req.valid || win_req.valid || cfc_word.valid || commit_arm ||
                   edge_start || track_start)) begin
      tb_error($sformatf(
               "request during reset: rom %b %h phy %b wb %b%b dce %b ureg %b win %b word %b pulses %b%b%b",
               rom_en,
               rom_addr,
               phy_wr.valid,
               wb_wr.valid,
               wb_rd.valid,
               dce_req.valid,
               ureg_req.valid,
               win_req.valid,
               cfc_word.valid,
               commit_arm,
               edge_start,
               track_start
               ));
    end
  end

  // ---------------------------------------------------------------------------
  // Test flow
  // ---------------------------------------------------------------------------

  string stream_name[NumStreams] = '{"word", "blk", "wb_wr", "wb_rd", "dce", "phy", "ureg", "misc"};

  function automatic void clear_streams();
    for (int s = 0; s < NumStreams; s++) begin
      exp_q[s].delete();
      obs_q[s].delete();
    end
  endfunction

  function automatic void clear_schedule();
    wait_events.delete();
    late_events.delete();
    wait_swap.delete();
    win_grant.delete();
    cap_all_q.delete();
    cap_any_q.delete();
  endfunction

  function automatic void compare_streams(string name);
    for (int s = 0; s < NumStreams; s++) begin
      int n = (exp_q[s].size() > obs_q[s].size()) ? exp_q[s].size() : obs_q[s].size();
      for (int k = 0; k < n; k++) begin
        string e = (k < exp_q[s].size()) ? exp_q[s][k] : "<none>";
        string o = (k < obs_q[s].size()) ? obs_q[s][k] : "<none>";
        if (e != o) begin
          tb_error($sformatf(
                   "%s: %s stream item %0d: expected %s, got %s", name, stream_name[s], k, e, o));
          break;
        end
      end
    end
  endfunction

  // Before an error or a reset, what was observed must be a prefix of the
  // expected streams
  function automatic void compare_prefix(string name);
    for (int s = 0; s < NumStreams; s++) begin
      for (int k = 0; k < obs_q[s].size(); k++) begin
        string e = (k < exp_q[s].size()) ? exp_q[s][k] : "<none>";
        if (e != obs_q[s][k]) begin
          tb_error(
              $sformatf(
              "%s: %s stream item %0d: expected %s, got %s", name, stream_name[s], k, e, obs_q[s][k]
              ));
          break;
        end
      end
    end
  endfunction

  // Resets the stubs and the model state and starts a run from the reset vector
  task automatic start_run(logic [11:0] stop_before = 12'hFFF, logic [11:0] stop_after = 12'hFFF);
    rst_n = 1'b0;
    @(negedge clk);
    clear_streams();
    waitt_exp.delete();
    model_reset();
    for (int a = 0; a < MemWords; a++) begin
      tb_mem[a] = mem_init(a);
      m_mem[a]  = tb_mem[a];
    end
    bank_q = 1'b0;
    m_bank = 1'b0;
    ev_no  = 0;
    win_no = 0;
    grp_no = 0;
    model_run(ResetVector, 20000, stop_before, stop_after);
    repeat (2) @(negedge clk);

    // The reset values are what the first cycle after reset presents: the
    // reset vector is fetched and announced
    if (!cfc_exec.vector || !rom_en || rom_addr != ResetVector[RomAw-1:0] || halted) begin
      tb_error("first cycle after reset does not enter the reset vector");
    end
    rst_n = 1'b1;
  endtask

  task automatic wait_halt(string name, int budget);
    int n = 0;
    while (!halted && n < budget) begin
      @(negedge clk);
      n++;
    end
    if (!halted) tb_error($sformatf("%s: watchdog, no HALT within %0d cycles", name, budget));
    repeat (3) @(negedge clk);
  endtask

  task automatic run_program(string name, int budget = 20000);
    start_run();
    wait_halt(name, budget);
    compare_streams(name);
    $display("[%0t] %s: %0d words, %0d writes, errors so far %0d", $time, name,
             obs_q[SWord].size(), obs_q[SWbWr].size(), errors);
  endtask

  // After an error the run continues at the recovery vector. The model takes
  // over from there with the result RAM as it is and only EvCmd pending.
  task automatic inject_error_and_check(string name, logic [7:0] pending_after);
    @(negedge clk);
    err_drive = 1'b1;
    @(negedge clk);
    err_drive = 1'b0;
    if (!cfc_exec.vector) tb_error($sformatf("%s: no vector pulse after the error", name));
    if (phy_wr.valid || wb_wr.valid || wb_rd.valid || dce_req.valid || cfc_exec.depth != 0) begin
      tb_error($sformatf("%s: state not cleared after the error", name));
    end
    if (rom_addr != RecoveryVector[RomAw-1:0] || !rom_en) begin
      tb_error($sformatf("%s: recovery vector not fetched", name));
    end
    clear_streams();
    waitt_exp.delete();
    for (int a = 0; a < MemWords; a++) m_mem[a] = tb_mem[a];
    for (int i = 0; i < NumRegs; i++) m_regs[i] = 'x;
    m_depth   = 0;
    m_pending = pending_after;
    m_writes  = 0;
    clear_schedule();
    ev_no  = 0;
    win_no = 0;
    grp_no = 0;
    model_run(RecoveryVector, 20000);
  endtask

  // ---------------------------------------------------------------------------
  // Programs
  // ---------------------------------------------------------------------------

  // Reset vector jumps to main; the recovery vector reports and halts
  function automatic void vectors();
    org(ResetVector);
    hdr();
    emit(e_br(OpJmp, 0, 0, L("main")));
    org(RecoveryVector);
    hdr();
    emit(e_li(1, 0, 16'hDEAD));
    emit(e_stat(StatStatus, 0, 1, 1, '0));
    emit(e_op(OpHalt));
  endfunction

  // Arithmetic, forwarding, branches, loops and calls with hand-computed results
  function automatic void prog_basic();
    vectors();
    org(12'h040);
    label("main");
    hdr();
    emit(e_li(1, 0, 16'd5));
    emit(e_li(2, 0, 16'd7));
    emit(e_alu(AluAdd, 3, 1, 2));
    emit(e_alu(AluSub, 4, 1, 2));
    emit(e_li(0, 0, 16'h0010));
    emit(e_ram(OpRamWr, 0, 0, 3, 8'h00));
    emit(e_ram(OpRamWr, 0, 0, 4, 8'h01));
    emit(e_alu(AluAdd, 5, 3, 3));
    emit(e_alu(AluAdd, 5, 5, 5));
    emit(e_alu(AluAdd, 5, 5, 1));
    emit(e_ram(OpRamWr, 0, 0, 5, 8'h02));
    emit(e_li(6, 0, 16'h5678));
    emit(e_li(6, 1, 16'h1234));
    emit(e_ram(OpRamWr, 0, 0, 6, 8'h03));
    emit(e_alu(AluMin, 7, 4, 1));
    emit(e_alu(AluMax, 8, 4, 1));
    emit(e_alui(AluShl, 9, 1, 14'd4));
    emit(e_ram(OpRamWr, 0, 0, 7, 8'h04));
    emit(e_ram(OpRamWr, 0, 0, 8, 8'h05));
    emit(e_ram(OpRamWr, 0, 0, 9, 8'h06));

    // A result used by the next word: after MIN, into a RAM address, and as
    // address and data of a RAM write
    emit(e_alu(AluMin, 15, 1, 4));
    emit(e_alu(AluAdd, 15, 15, 2));
    emit(e_ram(OpRamRd, 13, 15, 0, 8'h0B));
    emit(e_ram(OpRamWr, 0, 13, 13, 8'h0E));
    emit(e_alu(AluCmp, 10, 1, 2));
    emit(e_br(OpBr, CondLess, 0, L("less")));
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'hBAD1));
    emit(e_op(OpHalt));

    label("less");
    hdr();
    emit(e_alu(AluCmp, 10, 2, 1));
    emit(e_br(OpBr, CondLess, 0, L("bad")));
    hdr();
    emit(e_li(11, 0, 16'd0));
    emit(e_loop(0, 0, 0, 16'd5));
    emit(e_br(OpJmp, 0, 0, L("loop1")));
    label("loop1");
    hdr();
    emit(e_alui(AluAdd, 11, 11, 14'd1));
    emit(e_br(OpBrLoop, 0, 0, L("loop1")));
    hdr();
    emit(e_ram(OpRamWr, 0, 0, 11, 8'h07));
    emit(e_li(12, 0, 16'd0));
    emit(e_li(13, 0, 16'd3));
    emit(e_loop(1, 1, 13, '0));
    emit(e_br(OpJmp, 0, 0, L("outer")));
    label("outer");
    hdr();
    emit(e_loop(0, 0, 0, 16'd4));
    emit(e_br(OpJmp, 0, 0, L("inner")));
    label("inner");
    hdr();
    emit(e_alui(AluAdd, 12, 12, 14'd1));
    emit(e_br(OpBrLoop, 0, 0, L("inner")));
    hdr();
    emit(e_br(OpBrLoop, 0, 1, L("outer")));
    hdr();
    emit(e_ram(OpRamWr, 0, 0, 12, 8'h08));
    emit(e_br(OpCall, 0, 0, L("sub1")));
    hdr();
    emit(e_ram(OpRamWr, 0, 0, 14, 8'h09));
    emit(e_alui(AluCmp, 14, 14, 14'd2));
    emit(e_br(OpBr, CondZero, 0, L("done")));
    label("bad");
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'hBAD2));
    emit(e_op(OpHalt));
    label("done");
    hdr();
    emit(e_stat(StatStatus, 1, 0, 0, 16'h600D));
    emit(e_op(OpHalt));

    org(12'h200);
    label("sub1");
    hdr();
    emit(e_br(OpCall, 0, 0, L("sub2")));
    hdr();
    emit(e_op(OpRet));
    label("sub2");
    hdr();
    emit(e_mov(OpMovR, 14, SpaceSeq, SeqIdxDepth));
    emit(e_op(OpRet));
  endfunction

  // Unit registers, setting writes, result RAM, status, DRAM commands, pulses,
  // capture and grant branches, waits and events
  function automatic void prog_units();
    phy_index_t x;
    vectors();
    org(12'h040);
    label("main");
    hdr();
    emit(e_mov(OpMovR, 1, SpaceRegs, 12'h003));
    emit(e_alui(AluAdd, 2, 1, 14'd1));
    emit(e_li(0, 0, 16'h0020));
    emit(e_ram(OpRamWr, 0, 0, 2, 8'h00));
    emit(e_mov(OpMovR, 3, SpacePat, PatIdxFlags));
    emit(e_mov(OpMovW, 3, SpaceEdge, EdgeIdxProbeOffset));
    emit(e_li(4, 0, 16'h006A));
    x = '{cls: PhyRdDq, sel: SelOne, unused: 1'b0, index: 6'd17};
    emit(e_mov(OpMovW, 4, SpacePhy, 12'(x)));
    x = '{cls: PhyWrDq, sel: SelLane, unused: 1'b0, index: 6'd2};
    emit(e_mov(OpMovW, 4, SpacePhy, 12'(x)));
    x = '{cls: PhyRdVref, sel: SelAll, unused: 1'b0, index: 6'd0};
    emit(e_mov(OpMovW, 4, SpacePhy, 12'(x)));
    x = '{cls: PhyRdGate, sel: SelOne, unused: 1'b0, index: 6'd4};
    emit(e_mov(OpMovW, 4, SpacePhy, 12'(x)));
    emit(e_mov(OpMovR, 5, SpacePhy, 12'(x)));
    emit(e_ram(OpRamRd, 6, 0, 0, 8'h00));
    emit(e_alu(AluAdd, 7, 6, 6));
    emit(e_ram(OpRamWr, 0, 0, 7, 8'h01));
    emit(e_br(OpJmp, 0, 0, L("dram")));

    label("dram");
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'h0101));
    emit(e_stat(StatIrq, 0, 1, 7, '0));
    emit(e_mrs(0, 3, 0, 14'h1234));
    emit(e_li(8, 0, 16'h3FFF));
    emit(e_li(8, 1, 16'h0003));
    emit(e_mrs(1, 5, 8, '0));
    emit(e_dcmd(DcmdAct, 3, 8));
    emit(e_dcmd(DcmdPre, 2, 0));
    emit(e_dcmd(DcmdPreAll, 0, 0));
    emit(e_dcmd(DcmdRef, 0, 0));
    emit(e_dcmd(DcmdHoldSet, 0, 0));
    emit(e_dcmd(DcmdHoldClr, 0, 0));
    emit(e_dcmd(7, 0, 0));
    emit(e_op(OpWinRel));
    emit(e_op(OpSetCommit));
    emit(e_sweep(SweepReadEye));
    emit(e_op(OpTrack));
    emit(e_grp(GrpRead, 0, 0, 1, 8'd16));
    emit(e_waite(8'(1 << EvGroup)));
    hdr();
    emit(e_br(OpBr, CondCapAll, 0, L("capall")));
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'hBAD3));
    emit(e_op(OpHalt));

    label("capall");
    hdr();
    emit(e_li(9, 0, 16'h01F5));
    emit(e_grp(GrpMpr, 1, 9, 0, '0));
    emit(e_waite(8'(1 << EvGroup)));
    hdr();
    emit(e_br(OpBr, CondCapAny, 0, L("bad")));
    hdr();
    emit(e_wreq(WinTraining, 0, 0, 16'h0100));
    hdr();
    emit(e_br(OpBr, CondNoGrant, 0, L("nogrant")));
    label("bad");
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'hBAD4));
    emit(e_op(OpHalt));

    label("nogrant");
    hdr();
    emit(e_li(10, 0, 16'h0777));
    emit(e_wreq(WinUpdate, 1, 10, '0));
    hdr();
    emit(e_br(OpBr, CondGrant, 0, L("grant")));
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'hBAD5));
    emit(e_op(OpHalt));

    label("grant");
    hdr();
    emit(e_waitt(0, 0, 21'd1));
    hdr();
    emit(e_waitt(0, 0, 21'd2));
    hdr();
    emit(e_waitt(0, 0, 21'd7));
    hdr();
    emit(e_li(11, 0, 16'd9));
    emit(e_waitt(1, 11, '0));
    hdr();
    emit(e_waite(8'((1 << EvCmd) | (1 << EvTick))));
    hdr();
    emit(e_mov(OpMovR, 12, SpaceSeq, SeqIdxEvents));
    emit(e_ram(OpRamWr, 0, 0, 12, 8'h02));
    emit(e_waite(8'(1 << EvSweep)));
    hdr();
    emit(e_mov(OpMovR, 13, SpaceSeq, SeqIdxEvents));
    emit(e_ram(OpRamWr, 0, 0, 13, 8'h03));
    emit(e_mov(OpMovR, 14, SpaceSeq, SeqIdxFlags));
    emit(e_ram(OpRamWr, 0, 0, 14, 8'h04));
    emit(e_li(1, 0, 16'h001F));
    emit(e_mov(OpMovW, 1, SpaceSeq, SeqIdxFlags));
    emit(e_mov(OpMovR, 2, SpaceSeq, SeqIdxFlags));
    emit(e_ram(OpRamWr, 0, 0, 2, 8'h05));
    emit(e_li(1, 0, 16'h0102));
    emit(e_mov(OpMovW, 1, SpaceSeq, SeqIdxLoop0 + 12'd2));
    emit(e_mov(OpMovR, 3, SpaceSeq, SeqIdxLoop0 + 12'd2));
    emit(e_ram(OpRamWr, 0, 0, 3, 8'h06));
    emit(e_stat(StatStatus, 1, 0, 0, 16'h600D));
    emit(e_op(OpHalt));
  endfunction

  // Seventeen buffer writes in one block: the last is not issued
  function automatic void prog_overflow();
    vectors();
    org(12'h040);
    label("main");
    hdr();
    emit(e_li(0, 0, 16'h0040));
    emit(e_li(1, 0, 16'h0077));
    for (int k = 0; k < 16; k++) emit(e_ram(OpRamWr, 0, 0, 1, 8'(k)));
    emit(e_stat(StatStatus, 0, 0, 0, 16'h0BAD));
    emit(e_ram(OpRamWr, 0, 0, 1, 8'h10));
    emit(e_br(OpJmp, 0, 0, L("next")));
    label("next");
    hdr();
    for (int k = 0; k < 15; k++) emit(e_ram(OpRamWr, 0, 0, 1, 8'(8'h20 + k)));
    emit(e_stat(StatStatus, 1, 0, 0, 16'h600D));
    emit(e_op(OpHalt));
  endfunction

  // Five nested calls (one overflow) and a return at depth zero
  function automatic void prog_stack();
    vectors();
    org(12'h040);
    label("main");
    hdr();
    emit(e_li(9, 0, 16'd0));
    emit(e_br(OpCall, 0, 0, L("s1")));
    label("after");
    hdr();
    emit(e_alui(AluAdd, 9, 9, 14'd1));
    emit(e_alui(AluCmp, 0, 9, 14'd2));
    emit(e_br(OpBr, CondGeq, 0, L("end")));
    hdr();
    emit(e_op(OpRet));
    label("end");
    hdr();
    emit(e_li(0, 0, 16'h0030));
    emit(e_ram(OpRamWr, 0, 0, 5, 8'h00));
    emit(e_ram(OpRamWr, 0, 0, 6, 8'h01));
    emit(e_ram(OpRamWr, 0, 0, 8, 8'h02));
    emit(e_ram(OpRamWr, 0, 0, 9, 8'h03));
    emit(e_op(OpHalt));
    org(12'h300);
    for (int k = 1; k <= 3; k++) begin
      label($sformatf("s%0d", k));
      hdr();
      emit(e_br(OpCall, 0, 0, L($sformatf("s%0d", k + 1))));
      hdr();
      emit(e_op(OpRet));
    end
    label("s4");
    hdr();
    emit(e_mov(OpMovR, 5, SpaceSeq, SeqIdxDepth));
    emit(e_br(OpCall, 0, 0, L("s5")));
    hdr();
    emit(e_alui(AluAdd, 8, 8, 14'd1));
    emit(e_op(OpRet));
    label("s5");
    hdr();
    emit(e_mov(OpMovR, 6, SpaceSeq, SeqIdxDepth));
    emit(e_op(OpRet));
  endfunction

  // Redirects: mid-block by the sequential candidate, a whole called block,
  // a return address, and an overlay PC whose low bits match an entry
  function automatic void prog_redirect();
    vectors();
    org(12'h040);
    label("main");
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'h00A1));
    emit(e_br(OpJmp, 0, 0, 12'h100));
    org(12'h100);
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'h00B1));
    emit(e_stat(StatStatus, 0, 0, 0, 16'h00B2));
    emit(e_stat(StatStatus, 0, 0, 0, 16'h00B3));
    emit(e_br(OpJmp, 0, 0, 12'h120));
    org(12'h120);
    hdr();
    emit(e_br(OpCall, 0, 0, 12'h140));
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'h00C2));
    emit(e_br(OpJmp, 0, 0, 12'h160));
    org(12'h140);
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'h0BAD));
    emit(e_op(OpRet));
    org(12'h160);
    hdr();
    emit(e_stat(StatStatus, 1, 0, 0, 16'h00D1));
    emit(e_op(OpHalt));

    org(12'h810);
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'h0B3B));
    emit(e_br(OpJmp, 0, 0, 12'h120));
    org(12'h830);
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'h005B));
    emit(e_op(OpRet));
    org(12'h840);
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'h00C3));
    emit(e_br(OpJmp, 0, 0, 12'h160));

    cam_set(0, 0, 11'h105, 9'h010, 8'd2, 16'hBEEF);
    cam_set(0, 1, 11'h140, 9'h030, 8'd0, 16'h0000);
    cam_set(0, 2, 11'h124, 9'h040, 8'd0, 16'h0000);
    cam_set(0, 3, 11'h011, 9'h1F0, 8'd1, 16'h1234);
    cam_set(0, 4, 11'h032, 9'h1F0, 8'd0, 16'h0000);
  endfunction

  // Bad parity, an undefined opcode, then a fetch outside both windows
  function automatic void prog_bad();
    vectors();
    org(12'h040);
    label("main");
    hdr();
    emit(e_li(0, 0, 16'h0050));
    emit(e_li(1, 0, 16'h0099));
    emit(e_ram(OpRamWr, 0, 0, 1, 8'h00) ^ 32'h0000_0100);
    emit(par(32'(OpIllegal14) << 26));
    emit(e_ram(OpRamWr, 0, 0, 1, 8'h01));
    emit(e_br(OpJmp, 0, 0, 12'hA00));
  endfunction

  // A wait inside a call with events pending; the recovery routine reads
  // what survived the error
  function automatic void prog_err();
    org(ResetVector);
    hdr();
    emit(e_br(OpJmp, 0, 0, L("main")));
    org(RecoveryVector);
    hdr();
    emit(e_waite(8'((1 << EvCmd) | (1 << EvTick))));
    hdr();
    emit(e_mov(OpMovR, 2, SpaceSeq, SeqIdxEvents));
    emit(e_mov(OpMovR, 3, SpaceSeq, SeqIdxDepth));
    emit(e_li(0, 0, 16'h0070));
    emit(e_ram(OpRamWr, 0, 0, 2, 8'h00));
    emit(e_ram(OpRamWr, 0, 0, 3, 8'h01));
    emit(e_stat(StatStatus, 1, 0, 0, 16'h0E0E));
    emit(e_op(OpHalt));
    org(12'h040);
    label("main");
    hdr();
    emit(e_li(1, 0, 16'h0011));
    emit(e_br(OpCall, 0, 0, L("sub")));
    hdr();
    emit(e_op(OpHalt));
    label("sub");
    hdr();
    emit(e_alui(AluAdd, 1, 1, 14'd1));
    label("wait");
    emit(e_waite(8'(1 << EvSweep)));
    hdr();
    emit(e_op(OpHalt));
  endfunction

  // A command request held by the engine when the error arrives
  function automatic void prog_err_held();
    vectors();
    org(12'h040);
    label("main");
    hdr();
    emit(e_li(1, 0, 16'h0011));
    label("mrs");
    emit(e_mrs(0, 1, 0, 14'h0123));
    emit(e_stat(StatStatus, 0, 0, 0, 16'h0BAD));
    emit(e_op(OpHalt));
  endfunction

  // Idle loop in the ROM; swaps redirect the block behind the wait
  function automatic void prog_swap();
    vectors();
    org(12'h040);
    label("main");
    hdr();
    emit(e_li(1, 0, 16'd0));
    emit(e_li(0, 0, 16'h0080));
    emit(e_br(OpJmp, 0, 0, L("idle")));
    label("idle");
    hdr();
    emit(e_waite(8'(1 << EvCmd), 1'b1));
    label("job");
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'h0001));
    emit(e_alui(AluAdd, 1, 1, 14'd1));
    emit(e_alui(AluCmp, 2, 1, 14'd3));
    emit(e_br(OpBr, CondGeq, 0, L("end")));
    hdr();
    emit(e_br(OpJmp, 0, 0, L("idle")));
    label("end");
    hdr();
    emit(e_ram(OpRamWr, 0, 0, 1, 8'h00));
    emit(e_stat(StatStatus, 1, 0, 0, 16'h600D));
    emit(e_op(OpHalt));

    emit_bank = 1'b1;
    org(12'h820);
    hdr();
    emit(e_stat(StatStatus, 0, 0, 0, 16'h0002));
    emit(e_alui(AluAdd, 1, 1, 14'd1));
    emit(e_alui(AluCmp, 2, 1, 14'd3));
    emit(e_br(OpBr, CondGeq, 0, L("end")));
    hdr();
    emit(e_br(OpJmp, 0, 0, L("idle")));
    emit_bank = 1'b0;
    cam_set(1, 0, L("job"), 9'h020, 8'd0, 16'h0000);
  endfunction

  // Random straight-line blocks, forward branches, loops, calls and waits
  function automatic logic [31:0] rand_body(bit in_loop);
    int kind = $urandom_range(0, 99);
    logic [31:0] w;
    phy_index_t x;
    if (kind < 25) begin
      w = e_alu(
          alu_func_e'($urandom_range(
              0, 15
          )),
          $urandom_range(
              0, 15
          ),
          $urandom_range(
              0, 15
          ),
          $urandom_range(
              0, 15)
      );
    end else if (kind < 35) begin
      w = e_alui(
          alu_func_e'($urandom_range(
              0, 15
          )),
          $urandom_range(
              0, 15
          ),
          $urandom_range(
              0, 15
          ),
          14'($urandom())
      );
    end else if (kind < 42) begin
      w = e_li($urandom_range(0, 15), $urandom_range(0, 1), 16'($urandom()));
    end else if (kind < 52) begin
      w = e_ram(OpRamWr, 0, $urandom_range(0, 15), $urandom_range(0, 15), 8'($urandom()));
    end else if (kind < 60) begin
      w = e_ram(OpRamRd, $urandom_range(0, 15), $urandom_range(0, 15), 0, 8'($urandom()));
    end else if (kind < 66) begin
      w = e_mov(OpMovR, $urandom_range(0, 15), space_e'($urandom_range(1, 15)), 12'($urandom()));
    end else if (kind < 70) begin
      logic [11:0] idx[7] = '{12'h000, 12'h001, 12'h002, 12'h004, 12'h005, 12'h007, 12'h008};
      w = e_mov(OpMovR, $urandom_range(0, 15), SpaceSeq, idx[$urandom_range(0, 6)]);
    end else if (kind < 74) begin
      w = e_mov(OpMovW, $urandom_range(0, 15), space_e'($urandom_range(2, 15)), 12'($urandom()));
    end else if (kind < 80) begin
      x = phy_index_t'(12'($urandom()));
      x.sel = phy_sel_e'($urandom_range(0, 3));
      x.cls = phy_class_e'($urandom_range(0, 5));
      w = e_mov(OpMovW, $urandom_range(0, 15), SpacePhy, 12'(x));
    end else if (kind < 84) begin
      w = e_stat(
          stat_kind_e'($urandom_range(
              0, 3
          )),
          $urandom_range(
              0, 1
          ),
          $urandom_range(
              0, 1
          ),
          $urandom_range(
              0, 15
          ),
          16'($urandom())
      );
    end else if (kind < 88) begin
      w = e_mrs($urandom_range(0, 1), $urandom_range(0, 7), $urandom_range(0, 15), 14'($urandom()));
    end else if (kind < 92) begin
      w = e_dcmd($urandom_range(0, 15), $urandom_range(0, 15), $urandom_range(0, 15));
    end else if (kind < 94) begin
      w = e_op(OpWinRel);
    end else if (kind < 96) begin
      case ($urandom_range(
          0, 2
      ))
        0: w = e_op(OpSetCommit);
        1: w = e_sweep(sweep_mode_e'($urandom_range(0, 15)));
        default: w = e_op(OpTrack);
      endcase
    end else if (kind < 98 && !in_loop) begin
      w = e_mov(OpMovW, $urandom_range(0, 15), SpaceSeq, 12'($urandom_range(0, 1)));
    end else begin
      w = e_alu(AluAdd, $urandom_range(0, 15), $urandom_range(0, 15), $urandom_range(0, 15));
    end
    // An occasional word with bad parity, which must not execute
    if ($urandom_range(0, 99) < 3) w[31] = !w[31];
    return w;
  endfunction

  function automatic void rand_block(int words, bit in_loop);
    for (int k = 0; k < words; k++) emit(rand_body(in_loop));
  endfunction

  function automatic void prog_random(int blocks, int subs);
    vectors();
    org(12'h040);
    label("main");
    hdr();
    for (int r = 0; r < NumRegs; r++) begin
      emit(e_li(r, 0, 16'($urandom())));
      emit(e_li(r, 1, 16'($urandom())));
    end
    emit(e_br(OpJmp, 0, 0, L("b1")));
    for (int b = 1; b <= blocks; b++) begin
      string next = (b + 1 > blocks) ? "final" : $sformatf("b%0d", b + 1);
      string skip = (b + 2 > blocks) ? "final" : $sformatf("b%0d", b + 2);
      label($sformatf("b%0d", b));
      hdr();
      rand_block($urandom_range(0, 8), 0);
      case ($urandom_range(
          0, 6
      ))
        0: emit(e_br(OpJmp, 0, 0, L(next)));
        1: emit(e_br(OpBr, $urandom_range(0, 15), 0, L(skip)));
        2: emit(e_br(OpCall, 0, 0, L($sformatf("s%0d", $urandom_range(0, subs - 1)))));
        3: emit(e_waitt(0, 0, 21'($urandom_range(0, 6))));
        4: emit(e_waite(8'($urandom_range(1, 63))));
        5: begin
          int lc = $urandom_range(0, 3);
          string body = $sformatf("b%0d_loop", b);
          emit(e_loop(lc, 0, 0, 16'($urandom_range(1, 3))));
          emit(e_br(OpJmp, 0, 0, L(body)));
          label(body);
          hdr();
          rand_block($urandom_range(0, 5), 1);
          emit(e_br(OpBrLoop, 0, lc, L(body)));
        end
        default: emit(e_wreq(win_kind_e'($urandom_range(0, 3)), 0, 0, 16'($urandom())));
      endcase
    end
    label("final");
    hdr();
    emit(e_li(0, 0, 16'h00C0));
    for (int r = 1; r < NumRegs; r++) emit(e_ram(OpRamWr, 0, 0, r, 8'(r)));
    emit(e_br(OpJmp, 0, 0, L("final2")));
    label("final2");
    hdr();
    emit(e_mov(OpMovR, 1, SpaceSeq, SeqIdxFlags));
    emit(e_mov(OpMovR, 2, SpaceSeq, SeqIdxEvents));
    for (int i = 0; i < NumLoops; i++) emit(e_mov(OpMovR, 3 + i, SpaceSeq, SeqIdxLoop0 + 12'(i)));
    for (int r = 1; r < 7; r++) emit(e_ram(OpRamWr, 0, 0, r, 8'(8'h10 + r)));
    emit(e_stat(StatStatus, 1, 0, 0, 16'h600D));
    emit(e_op(OpHalt));

    // Subroutines; the first calls the second
    org(12'h600);
    for (int k = 0; k < subs; k++) begin
      label($sformatf("s%0d", k));
      hdr();
      rand_block($urandom_range(0, 6), 0);
      if (k == 0 && subs > 1) begin
        emit(e_br(OpCall, 0, 0, L("s1")));
        hdr();
      end
      emit(e_op(OpRet));
    end
  endfunction

  // Each program is laid out twice so that forward labels resolve. Random
  // programs draw the same numbers on both passes.
  function automatic void build(int which, int unsigned seed = 0);
    int unsigned state;
    labels.delete();
    for (pass_no = 1; pass_no <= 2; pass_no++) begin
      clear_images();
      if (which == 9) begin
        state = $urandom(seed);
      end
      case (which)
        0: prog_basic();
        1: prog_units();
        2: prog_overflow();
        3: prog_stack();
        4: prog_redirect();
        5: prog_bad();
        6: prog_err();
        7: prog_err_held();
        8: prog_swap();
        9: prog_random(12 + seed % 10, 3);
        default: ;
      endcase
    end
  endfunction

  function automatic void check_mem(string name, int a, logic [31:0] value);
    if (tb_mem[a] !== value) begin
      tb_error($sformatf("%s: result RAM %02h is %08h, expected %08h", name, a, tb_mem[a], value));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int n;
    int unsigned seed;
    // Released resets fall in the update region of time zero, so every flop sees the edge
    rst_n <= 1'b0;
    errors = 0;
    ready_pct = 60;
    cycle = 0;
    taken_age = 0;
    waitt_len = 0;
    clear_schedule();

    build(0);
    run_program("basic");
    check_mem("basic", 8'h10, 32'd12);
    check_mem("basic", 8'h11, 32'hFFFF_FFFE);
    check_mem("basic", 8'h12, 32'd53);
    check_mem("basic", 8'h13, 32'h1234_5678);
    check_mem("basic", 8'h14, 32'hFFFF_FFFE);
    check_mem("basic", 8'h15, 32'd5);
    check_mem("basic", 8'h16, 32'd80);
    check_mem("basic", 8'h17, 32'd5);
    check_mem("basic", 8'h18, 32'd12);
    check_mem("basic", 8'h19, 32'd2);
    check_mem("basic", 8'h1A, 32'd12);

    // The same program with a wrong tag on every JMP, BR, BLC, CALL, RET and
    // HALT runs exactly as before
    tag_flip = 8'hA5;
    clear_schedule();
    build(0);
    run_program("basic with wrong tags");
    check_mem("basic with wrong tags", 8'h10, 32'd12);
    check_mem("basic with wrong tags", 8'h1A, 32'd12);
    tag_flip = '0;

    // Units, waits and events; the schedule is written out here
    ready_pct = 50;
    clear_schedule();
    wait_events = '{8'h00, 8'h00, 8'(1 << EvTick), 8'h00};
    late_events = '{8'h00, 8'h00, 8'(1 << EvSweep), 8'h00};
    wait_swap   = '{0, 0, 0, 0};
    cap_all_q   = '{1, 0};
    cap_any_q   = '{1, 0};
    win_grant   = '{0, 1};
    build(1);
    run_program("units");
    check_mem("units", 8'h20, 32'hEE03_5004);
    check_mem("units", 8'h21, 32'hDC06_A008);
    check_mem("units", 8'h22, 32'(1 << EvTick));
    check_mem("units", 8'h23, 32'(1 << EvSweep));
    check_mem("units", 8'h25, 32'h0000_001F);
    check_mem("units", 8'h26, 32'h0000_0102);

    // Its WAITEs with a wrong tag, then as idle waits
    for (int variant = 0; variant < 2; variant++) begin
      tag_flip = (variant == 0) ? 8'h5A : '0;
      waite_idle = variant == 1;
      clear_schedule();
      wait_events = '{8'h00, 8'h00, 8'(1 << EvTick), 8'h00};
      late_events = '{8'h00, 8'h00, 8'(1 << EvSweep), 8'h00};
      wait_swap   = '{0, 0, 0, 0};
      cap_all_q   = '{1, 0};
      cap_any_q   = '{1, 0};
      win_grant   = '{0, 1};
      build(1);
      run_program((variant == 0) ? "units with wrong tags" : "units with idle waits");
      check_mem("units again", 8'h22, 32'(1 << EvTick));
      check_mem("units again", 8'h23, 32'(1 << EvSweep));
    end
    tag_flip = '0;
    waite_idle = 1'b0;

    clear_schedule();
    build(2);
    run_program("overflow");
    for (int k = 0; k < 16; k++) check_mem("overflow", 8'h40 + k, 32'h77);
    check_mem("overflow", 8'h50, mem_init(8'h50));
    for (int k = 0; k < 15; k++) check_mem("overflow", 8'h60 + k, 32'h77);

    clear_schedule();
    build(3);
    run_program("stack");
    check_mem("stack", 8'h30, 32'd4);
    check_mem("stack", 8'h31, 32'd4);
    check_mem("stack", 8'h32, 32'd0);
    check_mem("stack", 8'h33, 32'd2);

    clear_schedule();
    build(4);
    run_program("redirect");
    n = 0;
    for (int k = 0; k < obs_q[SWord].size(); k++) begin
      if (obs_q[SWord][k] == f_word(12'h810, e_hdr(OpSigD, 16'h1111), 1, 8'd2, 16'hBEEF)) n++;
    end
    if (n != 1) tb_error("redirect: mid-block redirect tag not seen once");
    begin
      automatic
      logic [15:0]
      order[7] = '{16'h00A1, 16'h00B1, 16'h00B2, 16'h0B3B, 16'h005B, 16'h00C3, 16'h00D1};
      foreach (order[k]) begin
        if (k >= obs_q[SWbWr].size() || obs_q[SWbWr][k] != f_wbwr(
                WbStatus, 8'h00, 32'(order[k]), k == 6
            )) begin
          tb_error($sformatf("redirect: status write %0d is not %04h", k, order[k]));
        end
      end
    end

    // Bad words and a fetch outside the windows; the checker's error is
    // played by the testbench once the third outside word is handed over
    clear_schedule();
    build(5);
    start_run(12'hFFF, 12'hA02);
    n = 0;
    while (obs_q[SWord].size() == 0 || obs_q[SWord][$] != f_word(
        12'hA02, '0, 0, '0, '0
    )) begin
      @(negedge clk);
      if (++n > 2000) begin
        tb_error("bad: no fetch outside the windows");
        break;
      end
    end
    compare_streams("bad");
    inject_error_and_check("bad", '0);
    wait_halt("bad", 2000);
    compare_streams("bad recovery");
    check_mem("bad", 8'h50, mem_init(8'h50));
    check_mem("bad", 8'h51, 32'h99);
    $display("[%0t] bad: recovery checked, errors so far %0d", $time, errors);

    // Error while waiting inside a call with EvCmd and EvTick pending
    clear_schedule();
    build(6);
    start_run(12'hFFF, L("wait"));
    n = 0;
    while (!(cfc_exec.waiting && cfc_exec.depth == 1) && n < 2000) begin
      @(negedge clk);
      n++;
    end
    repeat (3) @(negedge clk);
    ev_test = 8'((1 << EvCmd) | (1 << EvTick));
    @(negedge clk);
    ev_test = '0;
    repeat (4) @(negedge clk);
    if (!cfc_exec.waiting) tb_error("err: wait ended on an event outside its mask");
    compare_streams("err");
    inject_error_and_check("err", 8'(1 << EvCmd));
    wait_halt("err", 2000);
    compare_streams("err recovery");
    check_mem("err", 8'h70, 32'(1 << EvCmd));
    check_mem("err", 8'h71, 32'd0);
    $display("[%0t] err: recovery checked, errors so far %0d", $time, errors);

    // Error while a command request is held
    clear_schedule();
    build(7);
    dce_block = 1'b1;
    start_run(12'hFFF, L("mrs"));
    n = 0;
    while (n < 8) begin
      @(negedge clk);
      if (dce_req.valid) begin
        n++;
        if (!cfc_exec.stall) tb_error("err_held: held request not reported as a stall");
      end
    end
    compare_streams("err_held");
    inject_error_and_check("err_held", '0);
    dce_block = 1'b0;
    wait_halt("err_held", 2000);
    compare_streams("err_held recovery");
    $display("[%0t] err_held: recovery checked, errors so far %0d", $time, errors);

    // Two bank swaps at the idle wait, with the next header already decoded
    clear_schedule();
    wait_events = '{8'(1 << EvCmd), 8'(1 << EvCmd), 8'(1 << EvCmd)};
    late_events = '{8'h00, 8'h00, 8'h00};
    wait_swap   = '{0, 1, 1};
    build(8);
    run_program("swap");
    check_mem("swap", 8'h80, 32'd3);
    begin
      automatic logic [15:0] order[4] = '{16'h0001, 16'h0002, 16'h0001, 16'h600D};
      foreach (order[k]) begin
        if (k >= obs_q[SWbWr].size() || obs_q[SWbWr][k+(k==3)] != f_wbwr(
                WbStatus, 8'h00, 32'(order[k]), k == 3
            )) begin
          tb_error($sformatf("swap: status write %0d is not %04h", k, order[k]));
        end
      end
    end

    // Random programs under different backpressure
    for (int t = 0; t < 12; t++) begin
      seed = $urandom();
      ready_pct = (t % 3 == 0) ? 100 : (t % 3 == 1) ? 70 : 35;
      clear_schedule();
      build(9, seed);
      run_program($sformatf("random%0d", t), 40000);
    end

    // Random programs cut by an error or a reset in mid-run
    for (int t = 0; t < 6; t++) begin
      seed = $urandom();
      ready_pct = 50;
      clear_schedule();
      build(9, seed);
      start_run();
      repeat ($urandom_range(20, 400)) @(negedge clk);
      compare_prefix($sformatf("cut%0d", t));
      if (t % 2 == 0) begin
        if (!halted) inject_error_and_check($sformatf("cut%0d", t), '0);
      end else begin
        start_run();
      end
      wait_halt($sformatf("cut%0d", t), 40000);
      compare_streams($sformatf("cut%0d", t));
      $display("[%0t] cut%0d: %s in mid-run, errors so far %0d", $time, t,
               (t % 2 == 0) ? "error" : "reset", errors);
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

endmodule
