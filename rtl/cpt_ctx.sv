// Context guard: live and committed PHY settings, and the result write buffer.
// The live copy drives the PHY and takes vector writes from the sequencer or the
// edge unit inside a granted window that no queued release has frozen. An armed
// checkpoint copies live to committed, and an error or the block reset isolation
// copies committed back to live in one cycle. Both copies sit on the PHY reset,
// so a block reset leaves the committed settings at the PHY.

`include "cpt_assert.svh"

module cpt_ctx
  import cpt_pkg::*;
#(
    parameter  int unsigned NumLanes = MaxLanes,
    localparam int unsigned NumBits  = NumLanes * LaneBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic phy_rst_ni,
    input logic blk_iso_i,

    // Setting writes
    input  phy_wr_t seq_wr_i,
    input  phy_wr_t edge_wr_i,
    output logic    wr_ready_o,
    output logic    edge_wr_ready_o,
    input  logic    set_ok_i,
    input  logic    set_frozen_i,
    input  logic    bursts_busy_i,

    // Commit and restore
    input  logic     chkpt_i,
    input  logic     commit_arm_i,
    input  err_t     err_i,
    output phy_set_t live_o,
    output logic     dirty_o,
    output logic     set_change_o,
    output logic     win_err_o,

    // Unit registers
    input  ureg_req_t ureg_req_i,
    output ureg_rsp_t ureg_rsp_o,

    // Write buffer
    input  wb_wr_t    wb_wr_i,
    output logic      wb_wr_ready_o,
    input  wb_rd_t    wb_rd_i,
    output ureg_rsp_t wb_rd_rsp_o,
    output logic      wb_empty_o,
    output stat_wr_t  stat_wr_o,

    // APB result window
    input  sub_req_t res_req_i,
    output sub_rsp_t res_rsp_o,

    // Result RAM
    output logic             ram_en_o,
    output logic             ram_we_o,
    output logic [ResAw-1:0] ram_addr_o,
    output logic [     31:0] ram_wdata_o,
    input  logic [     31:0] ram_rdata_i
);

  localparam int unsigned NumCodes = 2 * MaxBits + 3 * MaxLanes;
  localparam int unsigned IndexW = 6;

  // phy_set_t and phy_mask_t list their codes in the same order, so code k of
  // the flattened set belongs to mask bit k
  typedef code_t [NumCodes-1:0] code_vec_t;
  typedef logic [NumCodes-1:0] code_mask_t;

  function automatic phy_mask_t build_active_mask();
    phy_mask_t mask;
    mask = '0;
    for (int unsigned b = 0; b < NumBits; b++) begin
      mask.rd_dq[b] = 1'b1;
      mask.wr_dq[b] = 1'b1;
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      mask.wr_dqs[l]  = 1'b1;
      mask.rd_gate[l] = 1'b1;
      mask.rd_vref[l] = 1'b1;
    end
    return mask;
  endfunction

  function automatic code_vec_t expand_mask(code_mask_t mask);
    code_vec_t bits;
    for (int unsigned k = 0; k < NumCodes; k++) begin
      bits[k] = {DelayW{mask[k]}};
    end
    return bits;
  endfunction

  localparam code_mask_t ActiveMask = code_mask_t'(build_active_mask());
  localparam code_vec_t ActiveBits = expand_mask(ActiveMask);

  phy_wr_t    wr;
  logic       wr_take;
  logic       wr_open;
  logic       wr_apply;
  logic       restore;
  logic       commit;
  logic       arm_q;
  logic       arm_d;
  code_vec_t  wr_value;
  code_mask_t wr_mask;
  code_vec_t  live_q;
  code_vec_t  live_d;
  code_vec_t  committed_q;
  code_vec_t  committed_d;
  logic       dirty_q;
  logic       set_change_q;

  // Write port

  // The sequencer's write in a frozen window is taken and refused, because
  // holding it could stall the microcode ahead of the checkpoint that the
  // release waits for. The edge unit's write waits for the window to end.
  assign wr = seq_wr_i.valid ? seq_wr_i : edge_wr_i;
  assign wr_ready_o = !bursts_busy_i && !blk_iso_i;
  assign edge_wr_ready_o = wr_ready_o && !set_frozen_i;
  assign wr_take = wr.valid && (seq_wr_i.valid ? wr_ready_o : edge_wr_ready_o);
  assign wr_open = set_ok_i && !set_frozen_i;
  assign wr_apply = wr_take && wr_open;
  assign wr_value = code_vec_t'(wr.value);
  assign wr_mask = code_mask_t'(wr.mask) & ActiveMask;

  // Commit and restore
  //
  // Isolation rises one cycle before the block reset asserts and falls one
  // cycle before it releases. While it is high we take no write and hold live
  // at committed, so the reset's assertion cannot disturb the settings. A
  // commit needs no gate of its own, because in a restore cycle it copies the
  // restored value.
  assign restore = blk_iso_i || err_i.valid;
  assign commit = chkpt_i && (arm_q || commit_arm_i);

  always_comb begin
    live_d = live_q;
    if (restore) begin
      live_d = committed_q;
    end else if (wr_apply) begin
      for (int unsigned k = 0; k < NumCodes; k++) begin
        if (wr_mask[k]) begin
          live_d[k] = wr_value[k];
        end
      end
    end
    committed_d = commit ? live_d : committed_q;
  end

  always_ff @(posedge clk_i or negedge phy_rst_ni) begin
    if (!phy_rst_ni) begin
      live_q <= '0;
      committed_q <= '0;
      dirty_q <= 1'b0;
      set_change_q <= 1'b0;
    end else begin
      live_q <= live_d;
      committed_q <= committed_d;
      dirty_q <= |((live_d ^ committed_d) & ActiveBits);
      set_change_q <= |((live_d ^ live_q) & ActiveBits);
    end
  end

  // The arm lives on the block reset, so the first checkpoint after a block
  // reset never commits probe settings
  always_comb begin
    arm_d = arm_q;
    if (err_i.valid || chkpt_i) begin
      arm_d = 1'b0;
    end else if (commit_arm_i) begin
      arm_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q <= 1'b0;
    end else begin
      arm_q <= arm_d;
    end
  end

  assign live_o = phy_set_t'(live_q);
  assign dirty_o = dirty_q;
  assign set_change_o = set_change_q;
  // The refusal is reported in the accept cycle, while the write is still in
  // the sequencer's execute stage, so the checker logs the write's own PC
  assign win_err_o = wr_take && !wr_open && !restore;

  // Unit register reads of the live codes

  phy_index_t  ureg_index;
  phy_set_t    live_set;
  logic [31:0] ureg_code;
  ureg_rsp_t   ureg_rsp_q;

  assign ureg_index = phy_index_t'(ureg_req_i.addr.index);
  assign live_set   = phy_set_t'(live_q);

  always_comb begin
    ureg_code = '0;
    case (ureg_index.cls)
      PhyRdDq: begin
        if (ureg_index.index < IndexW'(NumBits)) begin
          ureg_code[DelayW-1:0] = live_set.rd_dq[ureg_index.index];
        end
      end
      PhyWrDq: begin
        if (ureg_index.index < IndexW'(NumBits)) begin
          ureg_code[DelayW-1:0] = live_set.wr_dq[ureg_index.index];
        end
      end
      PhyWrDqs: begin
        if (ureg_index.index < IndexW'(NumLanes)) begin
          ureg_code[DelayW-1:0] = live_set.wr_dqs[ureg_index.index];
        end
      end
      PhyRdGate: begin
        if (ureg_index.index < IndexW'(NumLanes)) begin
          ureg_code[DelayW-1:0] = live_set.rd_gate[ureg_index.index];
        end
      end
      PhyRdVref: begin
        if (ureg_index.index < IndexW'(NumLanes)) begin
          ureg_code[DelayW-1:0] = live_set.rd_vref[ureg_index.index];
        end
      end
      default: begin
        ureg_code = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ureg_rsp_q <= '0;
    end else begin
      ureg_rsp_q.valid <= ureg_req_i.valid && !ureg_req_i.write &&
                          ureg_req_i.addr.space == SpacePhy;
      ureg_rsp_q.rdata <= (ureg_req_i.valid && !ureg_req_i.write &&
                           ureg_req_i.addr.space == SpacePhy) ? ureg_code : '0;
    end
  end

  assign ureg_rsp_o = ureg_rsp_q;

  logic unused_inputs;
  assign unused_inputs = ^{err_i.cls, ureg_req_i.wdata, ureg_index.sel, ureg_index.unused};

  // Write buffer and RAM port

  cpt_ctx_wbuf u_wbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .commit_i     (chkpt_i),
      .drop_i       (err_i.valid),
      .wb_wr_i      (wb_wr_i),
      .wb_wr_ready_o(wb_wr_ready_o),
      .wb_rd_i      (wb_rd_i),
      .wb_rd_rsp_o  (wb_rd_rsp_o),
      .wb_empty_o   (wb_empty_o),
      .stat_wr_o    (stat_wr_o),
      .res_req_i    (res_req_i),
      .res_rsp_o    (res_rsp_o),
      .ram_en_o     (ram_en_o),
      .ram_we_o     (ram_we_o),
      .ram_addr_o   (ram_addr_o),
      .ram_wdata_o  (ram_wdata_o),
      .ram_rdata_i  (ram_rdata_i)
  );

  // Assertions

  logic seq_wait;
  logic edge_wait;

  assign seq_wait  = seq_wr_i.valid && !wr_ready_o && !err_i.valid;
  assign edge_wait = edge_wr_i.valid && !edge_wr_ready_o && !err_i.valid;

  `CPT_ASSERT(WritersExclusive, !(seq_wr_i.valid && edge_wr_i.valid))
  `CPT_ASSERT(SeqWrHeld, seq_wait |=> seq_wr_i.valid && $stable(seq_wr_i))
  `CPT_ASSERT(EdgeWrHeld, edge_wait |=> edge_wr_i.valid && $stable(edge_wr_i))
  `CPT_ASSERT(RestoreOnError, err_i.valid |=> live_q == committed_q, clk_i, phy_rst_ni)
  `CPT_ASSERT(RestoreOnIsolation, blk_iso_i |=> live_q == committed_q, clk_i, phy_rst_ni)
  `CPT_ASSERT(LiveOnlyByWriteOrRestore, !wr_apply && !restore |=> $stable(live_q), clk_i,
              phy_rst_ni)
  `CPT_ASSERT(CommittedChangesOnlyByCommit, !commit |=> $stable(committed_q), clk_i, phy_rst_ni)
  `CPT_ASSERT(CommittedHeldInIsolation, blk_iso_i |=> $stable(committed_q), clk_i, phy_rst_ni)
  `CPT_ASSERT(CommittedHeldOnError, err_i.valid |=> $stable(committed_q), clk_i, phy_rst_ni)
  `CPT_ASSERT(InactiveCodesZero, ((live_q | committed_q) & ~ActiveBits) == '0, clk_i, phy_rst_ni)
  `CPT_ASSERT(DirtyExact, dirty_q == (live_q != committed_q), clk_i, phy_rst_ni)
  `CPT_ASSERT(LiveHeldOutsideWindow, $changed(live_q) |-> set_ok_i && $past(set_ok_i), clk_i,
              phy_rst_ni)
  `CPT_ASSERT(LiveHeldWhileFrozen, set_frozen_i && !restore |=> $stable(live_q), clk_i, phy_rst_ni)
  `CPT_ASSERT(EdgeHeldWhileFrozen, set_frozen_i |-> !edge_wr_ready_o)
  `CPT_ASSERT(SeqWriteNeverHeldByFreeze, !bursts_busy_i && !blk_iso_i |-> wr_ready_o)
  `CPT_ASSERT_KNOWN(LiveKnown, live_q, clk_i, phy_rst_ni)
  `CPT_ASSERT_KNOWN(WrReadyKnown, wr_ready_o, clk_i, phy_rst_ni)
  `CPT_COVER(CommitArmed, commit)
  `CPT_COVER(CheckpointUnarmed, chkpt_i && !arm_q && !commit_arm_i)
  `CPT_COVER(ErrorRestoresChange, err_i.valid && dirty_q)
  `CPT_COVER(WriteRefused, wr_take && !set_ok_i)
  `CPT_COVER(WriteRefusedFrozen, wr_take && set_ok_i && set_frozen_i)
  `CPT_COVER(EdgeWriteHeldFrozen, edge_wr_i.valid && wr_ready_o && set_frozen_i)

endmodule
