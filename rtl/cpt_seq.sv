// Microcode sequencer: fetch, decode and execute over the ROM and the active
// overlay bank. A word reaches the checker in the cycle it leaves decode for
// execute, so words that a branch, a bank swap or an error flushes never change
// the checker's state. A taken branch resolves in execute and costs two
// bubbles; an error flushes all three stages and restarts at the recovery
// vector.

module cpt_seq
  import cpt_pkg::*;
  import cpt_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ROM and overlay fetch
    output logic                                 rom_en_o,
    output logic        [  RomAw-1:0]            rom_addr_o,
    input  logic        [  WordW-1:0]            rom_data_i,
    output logic                                 ovl_en_o,
    output logic        [  OvlAw-1:0]            ovl_addr_o,
    input  logic        [  WordW-1:0]            ovl_data_i,
    output logic        [NumCand-1:0][RomAw-1:0] cam_key_o,
    input  cam_result_t [NumCand-1:0]            cam_result_i,
    input  logic                                 swap_i,
    output logic                                 safe_o,

    // Checker
    output cfc_word_t cfc_word_o,
    output cfc_exec_t cfc_exec_o,
    input  err_t      err_i,
    input  logic      chkpt_i,

    // Unit registers
    output ureg_req_t ureg_req_o,
    input  ureg_rsp_t ureg_rsp_i,

    // Settings and write buffer
    output phy_wr_t phy_wr_o,
    input  logic    phy_wr_ready_i,
    output logic    commit_arm_o,
    output wb_wr_t  wb_wr_o,
    input  logic    wb_wr_ready_i,
    output wb_rd_t  wb_rd_o,
    input  ureg_rsp_t wb_rd_rsp_i,

    // Command engine and edge unit
    output dce_req_t    dce_req_o,
    input  logic        dce_ready_i,
    output win_req_t    win_req_o,
    input  win_done_t   win_done_i,
    output logic        edge_start_o,
    output sweep_mode_e edge_mode_o,
    output logic        track_start_o,

    // Events and capture results
    input logic        [NumEvents-1:0] events_i,
    input grp_result_t                 grp_result_i,

    // Status
    output logic           halted_o,
    output logic [PcW-1:0] pc_o
);

  `include "cpt_assert.svh"

  // Error and swap sequencing
  logic                   vector_q;
  logic                   swap_q;
  logic                   error;
  logic                   flush;

  // Fetch to decode
  logic                   dec_valid;
  logic       [  PcW-1:0] dec_pc;
  logic       [WordW-1:0] dec_word;
  fetch_tag_t             dec_tag;
  logic                   advance;

  // Decode to execute
  logic       [RegAw-1:0] ra_idx;
  logic       [RegAw-1:0] rb_idx;
  logic       [     31:0] ra_data;
  logic       [     31:0] rb_data;
  dec_t                   dec;

  // Execute
  logic                   exec_free;
  logic                   redirect;
  logic                   redirect_ret;
  logic       [  PcW-1:0] target;
  logic       [  PcW-1:0] ret_pc;
  logic                   halt;
  logic                   exec_safe;
  logic                   rf_we;
  logic       [RegAw-1:0] rf_widx;
  logic       [     31:0] rf_wdata;
  cfc_exec_t              exec_events;

  // A halted sequencer stays halted until reset, so it ignores errors
  assign error   = err_i.valid && !halted_o;
  assign flush   = error || redirect || halt || swap_q;
  assign advance = dec_valid && exec_free && !flush;

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------

  cpt_seq_fetch u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .vector_i      (error),
      .redirect_i    (redirect),
      .redirect_ret_i(redirect_ret),
      .target_i      (target),
      .ret_pc_i      (ret_pc),
      .refetch_i     (swap_q),
      .refetch_pc_i  (pc_o),
      .halt_i        (halt),
      .advance_i     (advance),
      .halted_o      (halted_o),
      .rom_en_o      (rom_en_o),
      .rom_addr_o    (rom_addr_o),
      .rom_data_i    (rom_data_i),
      .ovl_en_o      (ovl_en_o),
      .ovl_addr_o    (ovl_addr_o),
      .ovl_data_i    (ovl_data_i),
      .cam_key_o     (cam_key_o),
      .cam_result_i  (cam_result_i),
      .dec_valid_o   (dec_valid),
      .dec_pc_o      (dec_pc),
      .dec_word_o    (dec_word),
      .dec_tag_o     (dec_tag)
  );

  cpt_seq_decode u_decode (
      .word_i   (dec_word),
      .pc_i     (dec_pc),
      .ra_idx_o (ra_idx),
      .rb_idx_o (rb_idx),
      .ra_data_i(ra_data),
      .rb_data_i(rb_data),
      .dec_o    (dec)
  );

  cpt_seq_rf u_rf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .we_i     (rf_we),
      .widx_i   (rf_widx),
      .wdata_i  (rf_wdata),
      .ra_idx_i (ra_idx),
      .rb_idx_i (rb_idx),
      .ra_data_o(ra_data),
      .rb_data_o(rb_data)
  );

  cpt_seq_exec u_exec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (advance),
      .dec_i         (dec),
      .flush_i       (error),
      .free_o        (exec_free),
      .redirect_o    (redirect),
      .redirect_ret_o(redirect_ret),
      .target_o      (target),
      .ret_pc_o      (ret_pc),
      .halt_o        (halt),
      .pc_o          (pc_o),
      .safe_o        (exec_safe),
      .we_o          (rf_we),
      .widx_o        (rf_widx),
      .wdata_o       (rf_wdata),
      .exec_o        (exec_events),
      .ureg_req_o    (ureg_req_o),
      .ureg_rsp_i    (ureg_rsp_i),
      .phy_wr_o      (phy_wr_o),
      .phy_wr_ready_i(phy_wr_ready_i),
      .commit_arm_o  (commit_arm_o),
      .wb_wr_o       (wb_wr_o),
      .wb_wr_ready_i (wb_wr_ready_i),
      .wb_rd_o       (wb_rd_o),
      .wb_rd_rsp_i   (wb_rd_rsp_i),
      .dce_req_o     (dce_req_o),
      .dce_ready_i   (dce_ready_i),
      .win_req_o     (win_req_o),
      .win_done_i    (win_done_i),
      .edge_start_o  (edge_start_o),
      .edge_mode_o   (edge_mode_o),
      .track_start_o (track_start_o),
      .events_i      (events_i),
      .grp_result_i  (grp_result_i)
  );

  // ---------------------------------------------------------------------------
  // Errors and bank swaps
  // ---------------------------------------------------------------------------

  // The vector pulse follows the error by one cycle, in the cycle the vector
  // address is presented, so the checker clears its state before the vector's
  // first word arrives. Reset enters the reset vector the same way.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_q <= 1'b1;
      swap_q   <= 1'b0;
    end else begin
      vector_q <= error;
      swap_q   <= swap_i && !error;
    end
  end

  assign safe_o = exec_safe && !error && !vector_q;

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------

  always_comb begin
    cfc_word_o.valid = advance;
    cfc_word_o.pc = dec_pc;
    cfc_word_o.word = dec_word;
    cfc_word_o.redirect = dec_tag.redirect;
    cfc_word_o.redirect_offset = dec_tag.offset;
    cfc_word_o.redirect_sig = dec_tag.sig;
  end

  // In the error cycle the events still report what happened at the ports;
  // the depth is already zero because the stack clears at the same edge.
  always_comb begin
    cfc_exec_o = exec_events;
    cfc_exec_o.vector = vector_q;
  end

  // Checkpoints need no action here
  logic unused_chkpt;
  assign unused_chkpt = ^{chkpt_i, err_i.cls};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `CPT_ASSERT(CfcWordNotInFlush, cfc_word_o.valid |-> !flush)
  `CPT_ASSERT(DepthBound, cfc_exec_o.depth <= DepthW'(CallDepth))
  `CPT_ASSERT(OneUnitRequest, $onehot0({phy_wr_o.valid, wb_wr_o.valid, wb_rd_o.valid,
                                        dce_req_o.valid}))
  // Held requests keep valid and payload until accepted; an error drops them
  `CPT_ASSERT(PhyWrHeld, phy_wr_o.valid && !phy_wr_ready_i && !error |=> $stable(phy_wr_o))
  `CPT_ASSERT(WbWrHeld, wb_wr_o.valid && !wb_wr_ready_i && !error |=> $stable(wb_wr_o))
  `CPT_ASSERT(WbRdHeld, wb_rd_o.valid && !wb_rd_rsp_i.valid && !error |=> $stable(wb_rd_o))
  `CPT_ASSERT(DceReqHeld, dce_req_o.valid && !dce_ready_i && !error |=> $stable(dce_req_o))
  `CPT_ASSERT(WinReqPulse, win_req_o.valid |=> !win_req_o.valid)
  `CPT_ASSERT(SafeOnlyWaiting, safe_o |-> cfc_exec_o.waiting && (cfc_exec_o.depth == '0))
  `CPT_ASSERT(NoRequestsWhenHalted,
              halted_o |-> !(phy_wr_o.valid || wb_wr_o.valid || wb_rd_o.valid || dce_req_o.valid))
  `CPT_ASSERT_KNOWN(CfcWordValidKnown, cfc_word_o.valid)
  `CPT_ASSERT_KNOWN(RequestValidsKnown, {phy_wr_o.valid, wb_wr_o.valid, wb_rd_o.valid,
                                         dce_req_o.valid, ureg_req_o.valid, win_req_o.valid})
  `CPT_ASSUME(SwapAtSafePoint, swap_i |-> safe_o)

  `CPT_COVER(SwapRefetch, swap_q)
  `CPT_COVER(ErrorWhileWaiting, error && exec_events.waiting)
  `CPT_COVER(ErrorWhileStalled, error && exec_events.stall)

endmodule
