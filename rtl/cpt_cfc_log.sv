// Error classification, per-class counters, first and last error log, and the
// checker's unit registers. The lowest class number wins when several sources
// fire together, and every source that fired is counted. Sources that fire in
// the cycle of an error pulse are counted but raise no second pulse, because
// every unit is already recovering from the first one.

module cpt_cfc_log
  import cpt_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic      [NumErrClasses-1:0] src_i,
    input  logic      [          PcW-1:0] word_pc_i,
    input  logic      [          PcW-1:0] exec_pc_i,
    input  logic                          job_done_i,
    input  logic                          in_patched_i,
    output logic                          fire_o,
    output err_t                          err_o,
    output cfc_stat_t                     stat_o,
    input  ureg_req_t                     ureg_req_i,
    output ureg_rsp_t                     ureg_rsp_o
);

  `include "cpt_assert.svh"

  localparam logic [ErrCntW-1:0] CountMax = '1;

  err_t err_d, err_q;
  logic [PcW-1:0] pc_d, pc_q;
  logic [NumErrClasses-1:0] src_q;
  logic [ErrCntW-1:0] consec_d, consec_q;
  cfc_stat_t stat_d, stat_q;
  ureg_rsp_t rsp_d, rsp_q;

  logic       [NumErrClasses-1:0] src_valid;
  err_class_e                     pick;
  logic                           pick_at_word;

  // Class 0 is ErrNone and never fires
  assign src_valid = {src_i[NumErrClasses-1:1], 1'b0};

  // Priority: lowest class number first
  always_comb begin
    pick = ErrNone;
    for (int k = NumErrClasses - 1; k >= 1; k--) begin
      if (src_valid[k]) begin
        pick = err_class_e'(k);
      end
    end
  end

  // Word classes log the PC of the word, the others the PC in execute
  assign pick_at_word = pick inside {ErrSignature, ErrEnterExit, ErrBlockLen, ErrParity,
                                     ErrIllegal};

  assign fire_o = (|src_valid) && !err_q.valid;

  always_comb begin
    err_d = '{valid: 1'b0, cls: ErrNone};
    pc_d  = pc_q;
    if (fire_o) begin
      err_d = '{valid: 1'b1, cls: pick};
      pc_d  = pick_at_word ? word_pc_i : exec_pc_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '{valid: 1'b0, cls: ErrNone};
      pc_q  <= '0;
      src_q <= '0;
    end else begin
      err_q <= err_d;
      pc_q  <= pc_d;
      src_q <= src_valid;
    end
  end

  // Counters and log, one cycle behind the sources
  always_comb begin
    stat_d = stat_q;

    for (int k = 1; k < NumErrClasses; k++) begin
      if (src_q[k] && (stat_q.count[k] != CountMax)) begin
        stat_d.count[k] = stat_q.count[k] + ErrCntW'(1);
      end
    end
    stat_d.count[0] = '0;

    if (err_q.valid) begin
      if (!stat_q.logged) begin
        stat_d.first_cls = err_q.cls;
        stat_d.first_pc = pc_q;
        stat_d.logged = 1'b1;
      end
      stat_d.last_cls = err_q.cls;
      stat_d.last_pc  = pc_q;
    end
  end

  // Consecutive errors, cleared when a job's end is committed
  always_comb begin
    consec_d = consec_q;
    if (err_q.valid && (err_q.cls != ErrAbort)) begin
      if (consec_q != CountMax) begin
        consec_d = consec_q + ErrCntW'(1);
      end
    end else if (job_done_i) begin
      consec_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '{
          count: '0,
          first_cls: ErrNone,
          first_pc: '0,
          last_cls: ErrNone,
          last_pc: '0,
          logged: 1'b0
      };
      consec_q <= '0;
    end else begin
      stat_q   <= stat_d;
      consec_q <= consec_d;
    end
  end

  // Unit register reads
  always_comb begin
    rsp_d = '0;
    if (ureg_req_i.valid && !ureg_req_i.write && (ureg_req_i.addr.space == SpaceCfc)) begin
      rsp_d.valid = 1'b1;
      unique case (ureg_req_i.addr.index)
        CfcIdxLastClass:   rsp_d.rdata = 32'(stat_q.last_cls);
        CfcIdxLastPc:      rsp_d.rdata = 32'(stat_q.last_pc);
        CfcIdxConsecutive: rsp_d.rdata = 32'(consec_q);
        CfcIdxInPatched:   rsp_d.rdata = 32'(in_patched_i);
        default: begin
          for (int k = 0; k < NumErrClasses; k++) begin
            if (ureg_req_i.addr.index == CfcIdxCount0 + 12'(k)) begin
              rsp_d.rdata = 32'(stat_q.count[k]);
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{src_i[0], ureg_req_i.wdata};

  assign err_o = err_q;
  assign stat_o = stat_q;
  assign ureg_rsp_o = rsp_q;

  `CPT_ASSERT(ErrOneCycle, err_q.valid |=> !err_q.valid)
  `CPT_ASSERT(ErrClassValid, err_q.valid == (err_q.cls != ErrNone))
  `CPT_ASSERT(RspOnlyAfterRead, rsp_q.valid |-> $past(ureg_req_i.valid && !ureg_req_i.write))
  `CPT_ASSERT(RspZeroWhenIdle, !rsp_q.valid |-> (rsp_q.rdata == '0))
  `CPT_ASSERT_KNOWN(ErrKnown, err_q)
  `CPT_COVER(AbsorbedSource, err_q.valid && (|src_valid))
  `CPT_COVER(TwoSources, $countones(src_valid) > 1)

endmodule
