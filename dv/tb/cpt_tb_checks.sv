// Port-level invariants, bound into cpt_top

module cpt_tb_checks
  import cpt_pkg::*;
#(
  parameter int unsigned NumLanes = MaxLanes,
  parameter int unsigned NumBits = NumLanes * LaneBits
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     phy_rst_ni,
  input logic                     pready_o,
  input logic                     irq_o,
  input logic                     dfi_phymstr_req_o,
  input logic                     dfi_phymstr_ack_i,
  input logic [1:0]               dfi_phymstr_type_o,
  input logic                     dfi_phymstr_state_sel_o,
  input logic                     dfi_phymstr_cs_state_o,
  input logic                     dfi_phyupd_req_o,
  input logic                     dfi_phyupd_ack_i,
  input logic [1:0]               dfi_phyupd_type_o,
  input dfi_cmd_t [NumPhases-1:0] dfi_mc_cmd_i,
  input dfi_cmd_t [NumPhases-1:0] dfi_phy_cmd_o,
  input code_t [NumBits-1:0]      phy_rd_dq_dly_o,
  input code_t [NumBits-1:0]      phy_wr_dq_dly_o,
  input code_t [NumLanes-1:0]     phy_wr_dqs_dly_o,
  input code_t [NumLanes-1:0]     phy_rd_gate_dly_o,
  input code_t [NumLanes-1:0]     phy_rd_vref_o,
  input logic                     phy_wl_pulse_o,
  input logic                     phy_trn_wrdata_valid_o
);

  // Set by the testbench once the first resets have been applied
  bit          enable = 1'b0;
  logic [1:0]  cmd_phase = 2'd0;
  int unsigned errors = 0;
  int unsigned code_changes = 0;
  int unsigned owned_cycles = 0;

  function automatic void fail(string msg);
    errors++;
    $error("[checks] %t: %s", $time, msg);
  endfunction

  // Grant books: a request is granted from the cycle after it sees its acknowledge
  logic mstr_granted_q;
  logic upd_granted_q;
  logic own;
  logic upd_win;
  logic win_active;

  // The block reset's assertion is synchronized, so the block keeps a granted window
  // until its request falls. Only the PHY reset clears the books at once.
  always @(posedge clk_i or negedge phy_rst_ni) begin
    if (!phy_rst_ni) begin
      mstr_granted_q <= 1'b0;
      upd_granted_q <= 1'b0;
    end else begin
      if (!dfi_phymstr_req_o) mstr_granted_q <= 1'b0;
      else if (dfi_phymstr_ack_i) mstr_granted_q <= 1'b1;
      if (!dfi_phyupd_req_o) upd_granted_q <= 1'b0;
      else if (dfi_phyupd_ack_i) upd_granted_q <= 1'b1;
    end
  end

  assign own = mstr_granted_q && dfi_phymstr_req_o;
  assign upd_win = upd_granted_q && dfi_phyupd_req_o;
  assign win_active = own || upd_win;

  // Expected reset state of the block for the current cycle
  int unsigned rst_low_edges = 0;
  int unsigned rst_high_edges = 0;
  int unsigned phy_high_edges = 0;
  bit          rst_active = 1'b0;
  bit          phy_active = 1'b1;
  logic        in_reset;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rst_low_edges++;
      rst_high_edges = 0;
      if (rst_low_edges >= 4) rst_active = 1'b1;
    end else begin
      rst_low_edges = 0;
      if (rst_active) begin
        rst_high_edges++;
        if (rst_high_edges >= 4) rst_active = 1'b0;
      end
    end
    if (!phy_rst_ni) begin
      phy_active = 1'b1;
      phy_high_edges = 0;
    end else if (phy_active) begin
      phy_high_edges++;
      if (phy_high_edges >= 6) phy_active = 1'b0;
    end
  end

  assign in_reset = rst_active || phy_active || !phy_rst_ni;

  // Codes change only inside a granted window
  localparam int unsigned CodesW = (2 * NumBits + 3 * NumLanes) * DelayW;

  logic [CodesW-1:0] codes;
  logic [CodesW-1:0] codes_q;
  assign codes = {phy_rd_dq_dly_o, phy_wr_dq_dly_o, phy_wr_dqs_dly_o, phy_rd_gate_dly_o, phy_rd_vref_o};

  always @(posedge clk_i) begin
    if (enable && phy_rst_ni && codes != codes_q) code_changes++;
    codes_q <= codes;
  end
  always @(posedge clk_i) if (enable && own) owned_cycles++;

  CodesOnlyInWindow: assert property (@(posedge clk_i) disable iff (!phy_rst_ni || !enable)
    $changed(codes) |-> $past(win_active))
    else fail("a delay or Vref code changed outside a granted window");

  CodesZeroInPhyReset: assert property (@(posedge clk_i) disable iff (!enable)
    !phy_rst_ni |-> codes == '0)
    else fail("codes not zero while the PHY reset is asserted");

  // Command port
  PassThroughUnlessOwned: assert property (@(posedge clk_i) disable iff (!enable)
    !own |-> dfi_phy_cmd_o == dfi_mc_cmd_i)
    else fail("command port differs from the controller's commands while the block does not own the bus");

  // The phases come in as an argument, so the property sees their sampled
  // values; read inside the function they would be the values after the edge
  function automatic bit block_phases_ok(dfi_cmd_t [NumPhases-1:0] phases);
    int commands = 0;
    for (int p = 0; p < NumPhases; p++) begin
      if (phases[p].cke !== 1'b1 || phases[p].reset_n !== 1'b1 || phases[p].odt !== 1'b0) return 1'b0;
      if (phases[p].cs_n !== 1'b1) begin
        if (p != cmd_phase) return 1'b0;
        commands++;
      end
    end
    return commands <= 1;
  endfunction

  BlockCommandsOnCmdPhase: assert property (@(posedge clk_i) disable iff (!enable || in_reset)
    own |-> block_phases_ok(dfi_phy_cmd_o))
    else fail("block command phases: a command off CMD_PHASE, cke/reset_n low or odt high");

  NoPulseOrWriteDataUnowned: assert property (@(posedge clk_i) disable iff (!enable || in_reset)
    phy_wl_pulse_o || phy_trn_wrdata_valid_o |-> own)
    else fail("leveling pulse or training write data while the block does not own the bus");

  // Handshakes
  MstrRiseAckLow: assert property (@(posedge clk_i) disable iff (!enable || in_reset)
    $rose(dfi_phymstr_req_o) |-> !dfi_phymstr_ack_i)
    else fail("phymstr request rose while the acknowledge is high");

  UpdRiseAckLow: assert property (@(posedge clk_i) disable iff (!enable || in_reset)
    $rose(dfi_phyupd_req_o) |-> !dfi_phyupd_ack_i)
    else fail("phyupd request rose while the acknowledge is high");

  MstrSelectHeld: assert property (@(posedge clk_i) disable iff (!enable || in_reset)
    !dfi_phymstr_req_o && $past(!in_reset) |-> $stable(dfi_phymstr_type_o) &&
    $stable(dfi_phymstr_state_sel_o) && $stable(dfi_phymstr_cs_state_o))
    else fail("phymstr type or selects changed while the request is low");

  MstrSelectValues: assert property (@(posedge clk_i) disable iff (!enable || in_reset)
    dfi_phymstr_req_o |-> dfi_phymstr_type_o inside {2'd0, 2'd3} && !dfi_phymstr_state_sel_o &&
    dfi_phymstr_cs_state_o)
    else fail("phymstr type, state_sel or cs_state out of the specified values");

  UpdTypeZero: assert property (@(posedge clk_i) disable iff (!enable)
    dfi_phyupd_type_o == 2'd0)
    else fail("phyupd type is not 0");

  UpdNoCommands: assert property (@(posedge clk_i) disable iff (!enable)
    upd_win |-> dfi_phy_cmd_o == dfi_mc_cmd_i)
    else fail("the block drove commands in an update window");

  OneWindowAtATime: assert property (@(posedge clk_i) disable iff (!enable || in_reset)
    !(dfi_phymstr_req_o && dfi_phyupd_req_o))
    else fail("phymstr and phyupd requests high together");

  // Outputs while the block is in reset
  InResetOutputs: assert property (@(posedge clk_i) disable iff (!enable)
    in_reset |-> !pready_o && !dfi_phymstr_req_o && !dfi_phyupd_req_o && !irq_o &&
    dfi_phy_cmd_o == dfi_mc_cmd_i)
    else fail("outputs in reset: pready, requests and irq low and commands passed through");

  KnownOutOfReset: assert property (@(posedge clk_i) disable iff (!enable || in_reset)
    !$isunknown({pready_o, irq_o, dfi_phymstr_req_o, dfi_phyupd_req_o, dfi_phy_cmd_o, codes,
                 phy_wl_pulse_o, phy_trn_wrdata_valid_o}))
    else fail("unknown value on a control output");

  MstrWindowCover: cover property (@(posedge clk_i) disable iff (!enable) $fell(own));
  UpdWindowCover: cover property (@(posedge clk_i) disable iff (!enable) $fell(upd_win));

endmodule
