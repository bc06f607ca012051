// Sequencer execute stage: ALU, flags, loop counters, call stack, waits and the
// unit requests. A word is registered here when it leaves decode, together with
// its request payloads, so every request leaves from a flop and is held until
// the unit accepts it. Branches resolve from registered flags in the first
// cycle, and waiting instructions stay here until their wait ends.

module cpt_seq_exec
  import cpt_pkg::*;
  import cpt_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pipeline
    input  logic           load_i,
    input  dec_t           dec_i,
    input  logic           flush_i,
    output logic           free_o,
    output logic           redirect_o,
    output logic           redirect_ret_o,
    output logic [PcW-1:0] target_o,
    output logic [PcW-1:0] ret_pc_o,
    output logic           halt_o,
    output logic [PcW-1:0] pc_o,
    output logic           safe_o,

    // Register write
    output logic             we_o,
    output logic [RegAw-1:0] widx_o,
    output logic [     31:0] wdata_o,

    // Checker events, gated by the caller on errors
    output cfc_exec_t exec_o,

    // Units
    output ureg_req_t                   ureg_req_o,
    input  ureg_rsp_t                   ureg_rsp_i,
    output phy_wr_t                     phy_wr_o,
    input  logic                        phy_wr_ready_i,
    output logic                        commit_arm_o,
    output wb_wr_t                      wb_wr_o,
    input  logic                        wb_wr_ready_i,
    output wb_rd_t                      wb_rd_o,
    input  ureg_rsp_t                   wb_rd_rsp_i,
    output dce_req_t                    dce_req_o,
    input  logic                        dce_ready_i,
    output win_req_t                    win_req_o,
    input  win_done_t                   win_done_i,
    output logic                        edge_start_o,
    output sweep_mode_e                 edge_mode_o,
    output logic                        track_start_o,
    input  logic        [NumEvents-1:0] events_i,
    input  grp_result_t                 grp_result_i
);

  `include "cpt_assert.svh"

  localparam int unsigned WriteCntW = $clog2(BlockWriteLimit + 1);
  localparam logic [NumEvents-1:0] KeepOnError = NumEvents'(1) << EvCmd;

  // Stage registers
  logic                                  x_valid_q;
  logic                                  x_first_q;
  dec_t                                  x_q;

  // Request valids; the payloads stay in x_q
  logic                                  ureg_valid_q;
  logic                                  phy_valid_q;
  logic                                  wb_wr_valid_q;
  logic                                  wb_rd_valid_q;
  logic                                  dce_valid_q;
  logic                                  win_valid_q;
  logic                                  edge_start_q;
  logic                                  track_start_q;
  logic                                  commit_arm_q;
  logic                                  overflow_q;

  // Architectural state
  seq_flags_t                            flags_q;
  seq_flags_t                            flags_d;
  logic       [ NumLoops-1:0][LoopW-1:0] loops_q;
  logic       [ NumLoops-1:0][LoopW-1:0] loops_d;
  logic       [ NumLoops-1:0]            loop_one_q;
  logic       [ NumLoops-1:0]            loop_one_d;
  logic       [NumEvents-1:0]            pending_q;
  logic       [NumEvents-1:0]            pending_d;
  logic       [NumEvents-1:0]            events_q;
  logic       [NumEvents-1:0]            events_d;
  logic       [   TimerW-1:0]            timer_q;
  logic       [   TimerW-1:0]            timer_d;
  logic       [WriteCntW-1:0]            writes_q;
  logic       [WriteCntW-1:0]            writes_d;

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  logic                                  is_wait;
  logic                                  wait_cond;
  logic                                  wait_end;
  logic                                  wait_hold;
  logic                                  movr_hold;
  logic                                  unit_stall;
  logic                                  stall;
  logic                                  done;

  assign is_wait = x_q.op inside {ExWaitT, ExWaitE, ExWinReq};

  always_comb begin
    unique case (x_q.op)
      ExWaitT:  wait_cond = (timer_q[TimerW-1:1] == '0);
      ExWaitE:  wait_cond = |(pending_q & x_q.a[NumEvents-1:0]);
      ExWinReq: wait_cond = win_done_i.valid;
      default:  wait_cond = 1'b0;
    endcase
  end

  // A wait ends at the earliest in its second cycle. WREQ needs no memory of
  // win_done, because the engine answers from a flop in the cycle after
  // win_req at the earliest, which is the second cycle (asserted below).
  assign wait_end = x_valid_q && is_wait && !x_first_q && wait_cond;
  assign wait_hold = x_valid_q && is_wait && !wait_end;
  assign movr_hold = x_valid_q && (x_q.op == ExMovrUnit) && x_first_q;

  assign unit_stall = (phy_valid_q && !phy_wr_ready_i) ||
                      (wb_wr_valid_q && !wb_wr_ready_i) ||
                      (wb_rd_valid_q && !wb_rd_rsp_i.valid) ||
                      (dce_valid_q && !dce_ready_i);
  assign stall = x_valid_q && (unit_stall || movr_hold);
  assign done = x_valid_q && !stall && !wait_hold;
  assign free_o = !x_valid_q || done;

  // ---------------------------------------------------------------------------
  // Branches
  // ---------------------------------------------------------------------------

  logic cond_true;
  logic taken;

  always_comb begin
    unique case (x_q.cond)
      CondZero:      cond_true = flags_q.zero;
      CondNotZero:   cond_true = !flags_q.zero;
      CondLess:      cond_true = flags_q.neg;
      CondGeq:       cond_true = !flags_q.neg;
      CondCapAll:    cond_true = flags_q.cap_all;
      CondCapNotAll: cond_true = !flags_q.cap_all;
      CondCapAny:    cond_true = flags_q.cap_any;
      CondCapNone:   cond_true = !flags_q.cap_any;
      CondGrant:     cond_true = flags_q.grant;
      CondNoGrant:   cond_true = !flags_q.grant;
      default:       cond_true = 1'b0;
    endcase
  end

  always_comb begin
    unique case (x_q.op)
      ExJmp, ExCall, ExRet: taken = 1'b1;
      ExBr:                 taken = cond_true;
      ExBlc:                taken = !loop_one_q[x_q.lc];
      default:              taken = 1'b0;
    endcase
    taken = taken && x_valid_q;
  end

  assign redirect_o = taken;
  assign redirect_ret_o = (x_q.op == ExRet);
  assign target_o = x_q.target;
  assign halt_o = x_valid_q && (x_q.op == ExHalt);
  assign pc_o = x_q.pc;

  // ---------------------------------------------------------------------------
  // Call stack
  // ---------------------------------------------------------------------------

  logic [DepthW-1:0] depth;
  logic [DepthW-1:0] depth_next;

  cpt_seq_stack u_stack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (flush_i),
      .push_i      (x_valid_q && (x_q.op == ExCall)),
      .pop_i       (x_valid_q && (x_q.op == ExRet)),
      .push_pc_i   (x_q.next_pc),
      .top_o       (ret_pc_o),
      .depth_o     (depth),
      .depth_next_o(depth_next)
  );

  // ---------------------------------------------------------------------------
  // ALU and register write
  // ---------------------------------------------------------------------------

  logic [31:0] alu_result;
  logic        alu_zero;
  logic        alu_neg;
  logic [31:0] seq_rdata;

  cpt_seq_alu u_alu (
      .func_i  (x_q.func),
      .a_i     (x_q.a),
      .b_i     (x_q.b),
      .shift_i (x_q.shift),
      .result_o(alu_result),
      .zero_o  (alu_zero),
      .neg_o   (alu_neg)
  );

  // SpaceSeq reads
  always_comb begin
    seq_rdata = '0;
    unique case (x_q.seq_index)
      SeqIdxEvents: seq_rdata = 32'(events_q);
      SeqIdxFlags:  seq_rdata = 32'(flags_q);
      SeqIdxDepth:  seq_rdata = 32'(depth);
      default: begin
        for (int unsigned i = 0; i < NumLoops; i++) begin
          if (x_q.seq_index == SeqIdxLoop0 + 12'(i)) begin
            seq_rdata = 32'(loops_q[i]);
          end
        end
      end
    endcase
  end

  always_comb begin
    we_o = 1'b0;
    wdata_o = alu_result;
    unique case (x_q.op)
      ExAlu:   we_o = (x_q.func != AluCmp);
      ExLi: begin
        we_o = 1'b1;
        wdata_o = x_q.a;
      end
      ExMovrSeq: begin
        we_o = 1'b1;
        wdata_o = seq_rdata;
      end
      ExMovrUnit: begin
        we_o = 1'b1;
        wdata_o = ureg_rsp_i.rdata;
      end
      ExRamRd: begin
        we_o = 1'b1;
        wdata_o = wb_rd_rsp_i.rdata;
      end
      default: we_o = 1'b0;
    endcase
    we_o = we_o && done;
  end

  assign widx_o = x_q.rd;

  // ---------------------------------------------------------------------------
  // Flags, loop counters, timer and events
  // ---------------------------------------------------------------------------

  logic seq_write;
  assign seq_write = done && (x_q.op == ExMovwSeq);

  always_comb begin
    flags_d = flags_q;
    if (done && (x_q.op == ExAlu) && (x_q.func != AluMov)) begin
      flags_d.zero = alu_zero;
      flags_d.neg  = alu_neg;
    end
    if (seq_write && (x_q.seq_index == SeqIdxFlags)) begin
      flags_d = seq_flags_t'(x_q.a[FlagsW-1:0]);
    end
    if (grp_result_i.valid) begin
      flags_d.cap_all = grp_result_i.all_pass;
      flags_d.cap_any = grp_result_i.any_pass;
    end
    if (win_done_i.valid) begin
      flags_d.grant = win_done_i.granted;
    end
  end

  // BLC decrements and branches unless the count reaches zero, so the branch
  // reads a registered "count is one" flag instead of the decrementer.
  always_comb begin
    loops_d = loops_q;
    loop_one_d = loop_one_q;
    if (done && (x_q.op == ExLoop)) begin
      loops_d[x_q.lc] = x_q.a[LoopW-1:0];
      loop_one_d[x_q.lc] = (x_q.a[LoopW-1:0] == LoopW'(1));
    end
    if (done && (x_q.op == ExBlc)) begin
      loops_d[x_q.lc] = loops_q[x_q.lc] - LoopW'(1);
      loop_one_d[x_q.lc] = (loops_q[x_q.lc] == LoopW'(2));
    end
    for (int unsigned i = 0; i < NumLoops; i++) begin
      if (seq_write && (x_q.seq_index == SeqIdxLoop0 + 12'(i))) begin
        loops_d[i] = x_q.a[LoopW-1:0];
        loop_one_d[i] = (x_q.a[LoopW-1:0] == LoopW'(1));
      end
    end
  end

  // The count is taken from operand a in the first cycle, not from decode, so
  // the timer stays off the register bypass. The first cycle also makes the
  // first decrement.
  always_comb begin
    timer_d = timer_q;
    if (x_valid_q && x_first_q && (x_q.op == ExWaitT)) begin
      timer_d = (x_q.a[TimerW-1:0] == '0) ? '0 : x_q.a[TimerW-1:0] - TimerW'(1);
    end else if (wait_hold && (x_q.op == ExWaitT) && (timer_q != '0)) begin
      timer_d = timer_q - TimerW'(1);
    end
  end

  // An event that arrives in the cycle WAITE clears its mask stays pending
  always_comb begin
    pending_d = pending_q | events_i;
    events_d  = events_q;
    if (flush_i) begin
      pending_d = (pending_q | events_i) & KeepOnError;
    end else if (wait_end && (x_q.op == ExWaitE)) begin
      pending_d = (pending_q & ~x_q.a[NumEvents-1:0]) | events_i;
      events_d  = pending_q & x_q.a[NumEvents-1:0];
    end else if (seq_write && (x_q.seq_index == SeqIdxEvents)) begin
      events_d = x_q.a[NumEvents-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Block write limit
  // ---------------------------------------------------------------------------

  // A write past the limit is not issued: its entry could only commit at the
  // next checkpoint, so it would wait on a full buffer forever. The checker
  // raises the window error from buf_overflow instead.
  logic write_ok;
  assign write_ok = (writes_q < WriteCntW'(BlockWriteLimit));

  always_comb begin
    writes_d = writes_q;
    if (flush_i || (load_i && (dec_i.op == ExSigA))) begin
      writes_d = '0;
    end else if (load_i && (dec_i.op == ExBufWr) && write_ok) begin
      writes_d = writes_q + WriteCntW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
      x_first_q <= 1'b0;
      x_q <= '0;
      ureg_valid_q <= 1'b0;
      phy_valid_q <= 1'b0;
      wb_wr_valid_q <= 1'b0;
      wb_rd_valid_q <= 1'b0;
      dce_valid_q <= 1'b0;
      win_valid_q <= 1'b0;
      edge_start_q <= 1'b0;
      track_start_q <= 1'b0;
      commit_arm_q <= 1'b0;
      overflow_q <= 1'b0;
      flags_q <= '0;
      loops_q <= '0;
      loop_one_q <= '0;
      pending_q <= '0;
      events_q <= '0;
      timer_q <= '0;
      writes_q <= '0;
    end else begin
      flags_q <= flags_d;
      loops_q <= loops_d;
      loop_one_q <= loop_one_d;
      pending_q <= pending_d;
      events_q <= events_d;
      timer_q <= timer_d;
      writes_q <= writes_d;

      // One-cycle pulses
      ureg_valid_q <= 1'b0;
      win_valid_q <= 1'b0;
      edge_start_q <= 1'b0;
      track_start_q <= 1'b0;
      commit_arm_q <= 1'b0;
      overflow_q <= 1'b0;
      x_first_q <= 1'b0;

      // Held requests
      if (phy_wr_ready_i) phy_valid_q <= 1'b0;
      if (wb_wr_ready_i) wb_wr_valid_q <= 1'b0;
      if (wb_rd_rsp_i.valid) wb_rd_valid_q <= 1'b0;
      if (dce_ready_i) dce_valid_q <= 1'b0;

      if (flush_i) begin
        x_valid_q <= 1'b0;
        phy_valid_q <= 1'b0;
        wb_wr_valid_q <= 1'b0;
        wb_rd_valid_q <= 1'b0;
        dce_valid_q <= 1'b0;
      end else if (load_i) begin
        x_valid_q <= 1'b1;
        x_first_q <= 1'b1;
        x_q <= dec_i;
        ureg_valid_q <= dec_i.op inside {ExMovrUnit, ExMovwUnit};
        phy_valid_q <= (dec_i.op == ExMovwPhy);
        wb_wr_valid_q <= (dec_i.op == ExBufWr) && write_ok;
        wb_rd_valid_q <= (dec_i.op == ExRamRd);
        dce_valid_q <= (dec_i.op == ExDce);
        win_valid_q <= (dec_i.op == ExWinReq);
        edge_start_q <= dec_i.edge_start;
        track_start_q <= dec_i.track_start;
        commit_arm_q <= dec_i.commit_arm;
        overflow_q <= (dec_i.op == ExBufWr) && !write_ok;
      end else if (done) begin
        x_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // The result RAM address is added here rather than in decode, so the
  // register bypass does not run through the adder. Both inputs are flops.
  logic [ResAw-1:0] ram_addr;
  logic             ram_write;

  assign ram_addr  = x_q.a[ResAw-1:0] + x_q.offset;
  assign ram_write = (x_q.wb_kind == WbRam);

  always_comb begin
    ureg_req_o = '{
        valid: ureg_valid_q,
        write: x_q.ureg_write,
        addr: x_q.uaddr,
        wdata: x_q.ureg_write ? x_q.a : '0
    };

    phy_wr_o.valid = phy_valid_q;
    phy_wr_o.mask = x_q.phy_mask;
    phy_wr_o.value = {$bits(phy_set_t) / DelayW{x_q.a[DelayW-1:0]}};

    wb_wr_o = '{
        valid: wb_wr_valid_q,
        kind: x_q.wb_kind,
        addr: ram_write ? ram_addr : '0,
        data: ram_write ? x_q.b : x_q.a
    };
    wb_rd_o = '{valid: wb_rd_valid_q, addr: ram_addr};
    dce_req_o = '{
        valid: dce_valid_q,
        op: x_q.dce_op,
        mr: x_q.dce_mr,
        bank: x_q.dce_bank,
        arg: x_q.a[17:0]
    };
    win_req_o = '{valid: win_valid_q, kind: x_q.win_kind, bound: x_q.a[15:0]};
  end

  assign commit_arm_o  = commit_arm_q;
  assign edge_start_o  = edge_start_q;
  assign edge_mode_o   = x_q.edge_mode;
  assign track_start_o = track_start_q;

  always_comb begin
    exec_o = '0;
    exec_o.blk_end = x_valid_q && x_first_q &&
                     (x_q.op inside {ExHalt, ExJmp, ExBr, ExBlc, ExCall, ExRet, ExWaitT,
                                     ExWaitE, ExWinReq});
    exec_o.taken = taken;
    exec_o.call = x_valid_q && (x_q.op == ExCall);
    exec_o.ret = x_valid_q && (x_q.op == ExRet);
    exec_o.wait_begin = x_valid_q && x_first_q && is_wait;
    exec_o.wait_end = wait_end;
    exec_o.waiting = wait_hold;
    exec_o.bounded_wait = x_valid_q && (x_q.op == ExWaitE) && !x_q.idle_wait;
    exec_o.stall = stall;
    exec_o.buf_write = wb_wr_valid_q && wb_wr_ready_i;
    exec_o.buf_overflow = overflow_q;
    exec_o.job_end = wb_wr_valid_q && wb_wr_ready_i && x_q.job_end;
    exec_o.commit_arm = commit_arm_q;
    exec_o.depth = depth_next;
    exec_o.pc = x_q.pc;
  end

  // Safe point for a bank swap: the idle WAITE at depth zero in the ROM, and
  // not in its first cycle or the cycle it ends
  assign safe_o = x_valid_q && (x_q.op == ExWaitE) && !x_first_q && !wait_end &&
                  (depth == '0) && (pc_region(
      x_q.pc
  ) == RegionRom);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `CPT_ASSERT(LoadOnlyWhenFree, load_i |-> free_o)
  `CPT_ASSERT(OneRequestAtATime, $onehot0({phy_valid_q, wb_wr_valid_q, wb_rd_valid_q, dce_valid_q}))
  `CPT_ASSERT(RequestsOnlyWhenValid,
              (phy_valid_q || wb_wr_valid_q || wb_rd_valid_q || dce_valid_q) |-> x_valid_q)
  for (genvar i = 0; i < NumLoops; i++) begin : g_loop_assert
    `CPT_ASSERT(LoopOneTracksCount, loop_one_q[i] == (loops_q[i] == LoopW'(1)))
  end
  `CPT_ASSERT(WinDoneNotInFirstCycle,
              win_done_i.valid |-> !(x_valid_q && x_first_q && (x_q.op == ExWinReq)))
  `CPT_ASSERT(WriteCountBound, writes_q <= WriteCntW'(BlockWriteLimit))
  `CPT_ASSERT_KNOWN(ExecValidKnown, x_valid_q)
  `CPT_COVER(WaitEndsOnEvent, wait_end && (x_q.op == ExWaitE))
  `CPT_COVER(EventInClearCycle,
             wait_end && (x_q.op == ExWaitE) && |(events_i & x_q.a[NumEvents-1:0]))
  `CPT_COVER(BlockWriteOverflow, overflow_q)

  // Fields that execute takes from elsewhere
  logic unused_fields;
  assign unused_fields = ^{x_q.edge_start, x_q.track_start, x_q.commit_arm,
                           grp_result_i.bit_pass, grp_result_i.lane_pass, ureg_rsp_i.valid};

endmodule
