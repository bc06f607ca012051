// Control-flow checker.
// Every word that leaves decode runs through the block FSM (SIGD, SIGS, SIGA,
// then the body up to one block end). At SIGS we compare Sreg ^ Areg ^ d with
// S, and at the block end we compare the body count with L and the word's tag
// with Sreg. A timer bounds the counted cycles between two signature checks
// and a second one every event wait that is not an idle wait. After an error
// we ignore the control flow until the sequencer enters a vector.

module cpt_cfc
  import cpt_pkg::*;
#(
    parameter bit               PatchEnable = 1'b1,
    parameter logic [RomAw-1:0] ProtLo      = cpt_ucode_pkg::ProtLo,
    parameter logic [RomAw-1:0] ProtHi      = cpt_ucode_pkg::ProtHi
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  cfc_cfg_t  cfg_i,
    input  cfc_word_t word_i,
    input  cfc_exec_t exec_i,
    input  logic      cap_err_i,
    input  logic      dfi_err_i,
    input  logic      ref_err_i,
    input  logic      win_err_i,
    input  logic      abort_i,
    output err_t      err_o,
    output logic      chkpt_o,
    output logic      in_patched_o,
    output cfc_stat_t stat_o,
    input  ureg_req_t ureg_req_i,
    output ureg_rsp_t ureg_rsp_o
);

  `include "cpt_assert.svh"

  typedef enum logic [2:0] {
    FlowHdrD,
    FlowHdrS,
    FlowHdrA,
    FlowBody,
    FlowRecover
  } flow_e;

  localparam int unsigned WrCountW = $clog2(BlockWriteLimit + 1);
  localparam logic [WrCountW-1:0] WrLimit = WrCountW'(BlockWriteLimit);
  localparam logic [TimeoutW-1:0] TimeoutMax = '1;
  localparam logic [WaitW-1:0] WaitMax = '1;
  localparam logic [RomAw-1:0] ProtSpan = ProtHi - ProtLo;

  flow_e flow_d, flow_q;
  logic [BodyLenW-1:0] count_d, count_q;
  logic [BodyLenW-1:0] last_d, last_q;
  logic [TimeoutW-1:0] timer_d, timer_q;
  logic [WaitW-1:0] wait_count_d, wait_count_q;
  logic halted_d, halted_q;
  logic [WrCountW-1:0] writes_d, writes_q;
  logic job_end_d, job_end_q;
  logic job_done_q;
  logic chkpt_d, chkpt_q;
  logic patched_d, patched_q;

  // Word decode
  insn_t       insn;
  insn_hdr_t   hdr;
  insn_end_t   blk_end;
  insn_waite_t waite;
  word_kind_e  kind;
  logic        pc_in_rom;
  logic        pc_in_ovl;
  logic        pc_in_prot;
  logic        word_parity_bad;
  logic        word_pc_bad;
  logic        word_op_bad;
  logic        word_idle_bad;
  logic        word_sound;

  assign insn = insn_t'(word_i.word);
  assign hdr = insn_hdr_t'(word_i.word);
  assign blk_end = insn_end_t'(word_i.word);
  assign waite = insn_waite_t'(word_i.word);
  assign kind = word_kind(word_i.word);
  assign pc_in_rom = word_i.pc < OvlBase;
  assign pc_in_ovl = PatchEnable && (word_i.pc >= OvlBase) && (word_i.pc <= OvlLimit);
  assign pc_in_prot = pc_in_rom && ((word_i.pc[RomAw-1:0] - ProtLo) <= ProtSpan);
  assign word_parity_bad = word_i.valid && !parity_ok(word_i.word);
  assign word_pc_bad = word_i.valid && !(pc_in_rom || pc_in_ovl);
  assign word_op_bad = word_i.valid && !word_parity_bad && (kind == KindIllegal);
  assign word_idle_bad = word_i.valid && !word_parity_bad && (insn.opcode == OpWaitEvent) &&
                         waite.idle && !pc_in_prot;
  assign word_sound = word_i.valid && !word_parity_bad && !word_pc_bad && !word_op_bad &&
                      !word_idle_bad;

  // Block FSM
  flow_e              flow_cur;
  logic               checking;
  logic               take_dist;
  logic               take_sig;
  logic               take_adj;
  logic               enter_exit_err;
  logic               block_len_err;
  logic               wait_pass;
  logic               halt_seen;
  logic               redirect_ok;
  logic               tag_bad;
  logic               fire;

  logic  [  SigW-1:0] sreg;
  logic               sig_match;
  logic               sig_pass;
  logic               sig_fail;
  logic               stack_err;
  logic  [DepthW-1:0] depth;

  // A word that arrives with the vector pulse belongs to the vector's block
  assign flow_cur = exec_i.vector ? FlowHdrD : flow_q;
  assign checking = flow_cur != FlowRecover;

  assign redirect_ok = (count_q == BodyLenW'(word_i.redirect_offset)) &&
                       (sreg == word_i.redirect_sig);

  // Sreg already holds this block's S even when the block end follows SIGA,
  // because SIGS loaded it two cycles earlier at the least
  assign tag_bad = is_tagged(insn.opcode) && (blk_end.tag != sreg[TagW-1:0]);

  always_comb begin
    flow_d = flow_cur;
    count_d = count_q;
    last_d = last_q;
    take_dist = 1'b0;
    take_sig = 1'b0;
    take_adj = 1'b0;
    enter_exit_err = 1'b0;
    block_len_err = 1'b0;
    wait_pass = 1'b0;
    halt_seen = 1'b0;

    if (word_sound && checking) begin
      if (word_i.redirect && (kind != KindSigD)) begin
        enter_exit_err = 1'b1;
      end else begin
        unique case (flow_cur)
          FlowHdrD: begin
            if (kind == KindSigD) begin
              take_dist = 1'b1;
              flow_d = FlowHdrS;
            end else begin
              enter_exit_err = 1'b1;
            end
          end

          FlowHdrS: begin
            if (kind == KindSigS) begin
              take_sig = 1'b1;
              last_d = hdr.body_len - BodyLenW'(1);
              block_len_err = hdr.body_len == '0;
              flow_d = FlowHdrA;
            end else begin
              enter_exit_err = 1'b1;
            end
          end

          FlowHdrA: begin
            if (kind == KindSigA) begin
              take_adj = 1'b1;
              count_d  = '0;
              flow_d   = FlowBody;
            end else begin
              enter_exit_err = 1'b1;
            end
          end

          FlowBody: begin
            if (word_i.redirect) begin
              // Mid-block redirect into the overlay: the new block's SIGD
              take_dist = 1'b1;
              block_len_err = !redirect_ok;
              flow_d = FlowHdrS;
            end else begin
              unique case (kind)
                KindBody: begin
                  block_len_err = count_q == last_q;
                  count_d = count_q + BodyLenW'(1);
                end
                KindBlkEnd: begin
                  block_len_err = (count_q != last_q) || tag_bad;
                  wait_pass = (count_q == last_q) && is_waiting(insn.opcode);
                  halt_seen = insn.opcode == OpHalt;
                  flow_d = FlowHdrD;
                end
                default: enter_exit_err = 1'b1;
              endcase
            end
          end

          default: ;
        endcase
      end
    end

    if (fire) begin
      flow_d = FlowRecover;
    end
  end

  assign sig_pass = take_sig && sig_match;
  assign sig_fail = take_sig && !sig_match;

  cpt_cfc_sig u_sig (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (exec_i.vector || err_o.valid),
      .check_i     (checking),
      .dist_valid_i(take_dist),
      .dist_i      (hdr.value),
      .sig_valid_i (take_sig),
      .sig_i       (hdr.value),
      .adj_valid_i (take_adj),
      .adj_i       (hdr.value),
      .call_i      (exec_i.call),
      .ret_i       (exec_i.ret),
      .depth_i     (exec_i.depth),
      .sig_match_o (sig_match),
      .sreg_o      (sreg),
      .stack_err_o (stack_err),
      .depth_o     (depth)
  );

  // Block timeout; a HALT stops the count until the next block
  logic timer_hold;
  logic timer_err;

  assign timer_hold = exec_i.waiting || exec_i.stall;
  assign timer_err = checking && !halted_q && !exec_i.vector && (cfg_i.timeout != '0) &&
                     (timer_q >= cfg_i.timeout);

  always_comb begin
    timer_d  = timer_q;
    halted_d = halted_q;
    if (exec_i.vector || sig_pass) begin
      timer_d  = '0;
      halted_d = 1'b0;
    end else begin
      if (checking && !halted_q && !timer_hold && (timer_q != TimeoutMax)) begin
        timer_d = timer_q + TimeoutW'(1);
      end
      if (halt_seen) begin
        halted_d = 1'b1;
      end
    end
  end

  // Event wait bound, counted from the cycle the WAITE enters execute
  logic wait_err;

  assign wait_err = checking && exec_i.bounded_wait && !exec_i.wait_begin &&
                    (cfg_i.wait_limit != '0) && (wait_count_q >= cfg_i.wait_limit);

  always_comb begin
    wait_count_d = '0;
    if (exec_i.bounded_wait) begin
      if (exec_i.wait_begin) begin
        wait_count_d = WaitW'(1);
      end else if (wait_count_q != WaitMax) begin
        wait_count_d = wait_count_q + WaitW'(1);
      end else begin
        wait_count_d = wait_count_q;
      end
    end
  end

  // Result writes since the block was entered
  logic writes_err;

  assign writes_err = checking && exec_i.buf_write && (writes_q == WrLimit);

  always_comb begin
    writes_d = writes_q;
    if (exec_i.vector || sig_pass) begin
      writes_d = WrCountW'(exec_i.buf_write);
    end else if (exec_i.buf_write && (writes_q != WrLimit)) begin
      writes_d = writes_q + WrCountW'(1);
    end
  end

  // Error sources by class
  logic [NumErrClasses-1:0] src;

  always_comb begin
    src = '0;
    src[ErrSignature] = checking && sig_fail;
    src[ErrEnterExit] = checking && enter_exit_err;
    src[ErrBlockLen] = checking && block_len_err;
    src[ErrTimeout] = timer_err || wait_err;
    src[ErrStack] = stack_err;
    src[ErrParity] = checking && word_parity_bad;
    src[ErrIllegal] = checking && (word_pc_bad || word_op_bad || word_idle_bad);
    src[ErrWindow] = win_err_i || exec_i.buf_overflow || writes_err;
    src[ErrCapture] = cap_err_i;
    src[ErrDfi] = dfi_err_i;
    src[ErrRefresh] = ref_err_i;
    src[ErrAbort] = abort_i;
  end

  cpt_cfc_log u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .src_i       (src),
      .word_pc_i   (word_i.pc),
      .exec_pc_i   (exec_i.pc),
      .job_done_i  (job_done_q),
      .in_patched_i(patched_q),
      .fire_o      (fire),
      .err_o       (err_o),
      .stat_o      (stat_o),
      .ureg_req_i  (ureg_req_i),
      .ureg_rsp_o  (ureg_rsp_o)
  );

  // Checkpoints
  logic job_commit;

  assign chkpt_d = (sig_pass || wait_pass) && !fire;

  // A job is complete only once the checkpoint after its job_end commits the
  // status write. An error before that drops the write, so the patched flag and
  // the consecutive count must survive it.
  assign job_commit = chkpt_d && (job_end_q || exec_i.job_end);
  assign job_end_d = (job_end_q || exec_i.job_end) && !job_commit && !err_o.valid;

  always_comb begin
    patched_d = patched_q;
    if (job_commit) begin
      patched_d = 1'b0;
    end
    if (word_i.valid && pc_in_ovl) begin
      patched_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flow_q <= FlowHdrD;
      count_q <= '0;
      last_q <= '0;
      timer_q <= '0;
      wait_count_q <= '0;
      halted_q <= 1'b0;
      writes_q <= '0;
      job_end_q <= 1'b0;
      job_done_q <= 1'b0;
      chkpt_q <= 1'b0;
      patched_q <= 1'b0;
    end else begin
      flow_q <= flow_d;
      count_q <= count_d;
      last_q <= last_d;
      timer_q <= timer_d;
      wait_count_q <= wait_count_d;
      halted_q <= halted_d;
      writes_q <= writes_d;
      job_end_q <= job_end_d;
      job_done_q <= job_commit;
      chkpt_q <= chkpt_d;
      patched_q <= patched_d;
    end
  end

  assign chkpt_o = chkpt_q;
  assign in_patched_o = patched_q;

  // Execute events the checker does not need
  logic unused_exec;
  assign unused_exec = ^{exec_i.blk_end, exec_i.taken, exec_i.wait_end, exec_i.commit_arm,
                         cfg_i.retry_limit, cfg_i.err_limit, insn.parity, insn.operand,
                         hdr.parity, hdr.opcode, blk_end.parity, blk_end.opcode,
                         blk_end.unused_a, blk_end.unused_b, waite.parity, waite.opcode,
                         waite.unused_a, waite.tag, waite.unused_b, waite.mask};

  `CPT_ASSERT(ChkptNotWithErr, !(chkpt_o && err_o.valid))
  `CPT_ASSERT(ChkptOneCycle, chkpt_o |=> !chkpt_o)
  `CPT_ASSERT(SigStackBounded, depth <= DepthW'(CallDepth))
  `CPT_ASSERT(CountWithinBlock, (flow_q == FlowBody) |-> (count_q <= last_q))
  `CPT_ASSERT(RecoverAfterErr, err_o.valid |-> (flow_q == FlowRecover))
  `CPT_ASSERT_KNOWN(ChkptKnown, chkpt_o)
  `CPT_ASSERT_KNOWN(PatchedKnown, in_patched_o)
  `CPT_ASSERT_KNOWN(WordValidKnown, word_i.valid)
  `CPT_ASSERT(BoundedWaitWaits, exec_i.bounded_wait |-> exec_i.waiting || exec_i.wait_end)
  `CPT_ASSERT(WaitCountIdle, !exec_i.bounded_wait |=> (wait_count_q == '0))
  if (!PatchEnable) begin : g_no_overlay
    `CPT_ASSERT(PatchedNeverSet, !in_patched_o)
  end

  `CPT_COVER(WaitCheckpoint, wait_pass && !fire)
  `CPT_COVER(RedirectPass, take_dist && word_i.redirect && redirect_ok)
  `CPT_COVER(TimerHeld, checking && timer_hold && (timer_q != '0))
  `CPT_COVER(JobCommitted, job_commit)
  `CPT_COVER(TagMismatch,
             word_sound && checking && (flow_cur == FlowBody) && (kind == KindBlkEnd) && tag_bad)
  `CPT_COVER(IdleWaitOutside, word_idle_bad)
  `CPT_COVER(WaitBoundReached, wait_err)

endmodule
