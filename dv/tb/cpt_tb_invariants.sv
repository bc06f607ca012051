// Invariants of the settings and the patch shadow, seen at the ports of cpt_top

module cpt_tb_invariants
  import cpt_pkg::*;
#(
  parameter int unsigned NumLanes = MaxLanes,
  parameter int unsigned NumBits = NumLanes * LaneBits
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 phy_rst_ni,
  input logic                 psel_i,
  input logic                 penable_i,
  input logic                 pwrite_i,
  input logic [ApbAw-1:0]     paddr_i,
  input logic [ApbDw-1:0]     pwdata_i,
  input logic [ApbDw-1:0]     prdata_o,
  input logic                 pready_o,
  input logic                 pslverr_o,
  input logic                 irq_o,
  input logic                 dfi_phymstr_req_o,
  input logic                 dfi_phymstr_ack_i,
  input logic                 dfi_phyupd_req_o,
  input logic                 dfi_phyupd_ack_i,
  input code_t [NumBits-1:0]  phy_rd_dq_dly_o,
  input code_t [NumBits-1:0]  phy_wr_dq_dly_o,
  input code_t [NumLanes-1:0] phy_wr_dqs_dly_o,
  input code_t [NumLanes-1:0] phy_rd_gate_dly_o,
  input code_t [NumLanes-1:0] phy_rd_vref_o
);

  localparam int unsigned CodesW = (2 * NumBits + 3 * NumLanes) * DelayW;

  // Interrupt causes that only an error sets: FATAL, CHECKER, PATCH_FALLBACK,
  // CAPTURE_ERR and DFI_ERR
  localparam logic [11:0] ErrorCauses = 12'hC8C;

  // A test that commits settings inside a window and then raises an error in
  // the same window clears restore_check, because the committed values then
  // differ from those at the last window end.
  bit          restore_check = 1'b1;
  int unsigned errors = 0;
  int unsigned restores_checked = 0;
  int unsigned locked_writes_refused = 0;

  function automatic void fail(string msg);
    errors++;
    $error("[invariants] %t: %s", $time, msg);
  endfunction

  // Armed at the first release of the PHY reset
  bit enable = 1'b0;
  always @(posedge clk_i) if (phy_rst_ni && rst_ni) enable <= 1'b1;

  // Windows
  logic mstr_granted_q;
  logic upd_granted_q;
  logic win_active;
  logic win_active_q;

  // A block reset drops the requests three cycles after it is asserted, once
  // the settings are restored, so only the PHY reset clears these books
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

  assign win_active = (mstr_granted_q && dfi_phymstr_req_o) || (upd_granted_q && dfi_phyupd_req_o);

  // Committed settings: the codes at the PHY when the last window ended, zero
  // after a PHY reset
  logic [CodesW-1:0] codes;
  logic [CodesW-1:0] committed_q;
  assign codes = {phy_rd_dq_dly_o, phy_wr_dq_dly_o, phy_wr_dqs_dly_o, phy_rd_gate_dly_o, phy_rd_vref_o};

  always @(posedge clk_i or negedge phy_rst_ni) begin
    if (!phy_rst_ni) begin
      committed_q <= '0;
      win_active_q <= 1'b0;
    end else begin
      win_active_q <= win_active;
      if (win_active_q && !win_active) committed_q <= codes;
    end
  end

  OutsideWindowCommitted: assert property (@(posedge clk_i) disable iff (!enable || !phy_rst_ni)
    !win_active && !win_active_q |-> codes == committed_q)
    else fail("codes outside a window differ from those at the end of the last window");

  // Settled codes at every release. The controller must see SETTLE cycles of
  // unchanged codes before a granted request falls. A block reset inside a
  // window restores the codes and drops the request one edge apart, which the
  // reset rules allow, so the checks skip the eight edges after rst_ni was low.
  localparam int unsigned StableW = 4;
  localparam int unsigned ResetQuiet = 8;

  logic [CodesW-1:0]  codes_q;
  logic [StableW-1:0] stable_q;
  logic [StableW-1:0] settle_q;
  logic [3:0]         reset_age_q;
  logic               reset_near;
  logic               release_fall;
  logic               mstr_req_q;
  logic               upd_req_q;
  int unsigned        releases_checked = 0;
  int unsigned        settle_min_seen = '1;

  always @(posedge clk_i or negedge phy_rst_ni) begin
    if (!phy_rst_ni) begin
      codes_q <= '0;
      stable_q <= '0;
      mstr_req_q <= 1'b0;
      upd_req_q <= 1'b0;
    end else begin
      mstr_req_q <= dfi_phymstr_req_o;
      upd_req_q <= dfi_phyupd_req_o;
      codes_q <= codes;
      if (codes != codes_q) stable_q <= StableW'(1);
      else if (stable_q != '1) stable_q <= stable_q + StableW'(1);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_age_q <= '0;
    else if (reset_age_q != 4'(ResetQuiet)) reset_age_q <= reset_age_q + 4'd1;
  end

  assign reset_near = !rst_ni || reset_age_q != 4'(ResetQuiet);
  assign release_fall = (mstr_granted_q && mstr_req_q && !dfi_phymstr_req_o) ||
                        (upd_granted_q && upd_req_q && !dfi_phyupd_req_o);

  always @(posedge clk_i) begin
    if (enable && phy_rst_ni && !reset_near && release_fall) begin
      releases_checked++;
      if (codes != codes_q) settle_min_seen = 0;
      else if (stable_q < settle_min_seen) settle_min_seen = stable_q;
    end
  end

  CodesStableWithoutWindow: assert property (@(posedge clk_i) disable iff (!enable || !phy_rst_ni || reset_near)
    !$past(win_active) |-> $stable(codes))
    else fail("a delay or Vref code changed while no window was granted");

  SettledBeforeRelease: assert property (@(posedge clk_i) disable iff (!enable || !phy_rst_ni || reset_near)
    release_fall |-> stable_q >= settle_q && codes == codes_q)
    else fail($sformatf("window released %0d cycles after a code change, SETTLE %0d%s", stable_q, settle_q,
                        (codes != codes_q) ? ", and a code changed as the request fell" : ""));

  SettledBeforeReleaseCover: cover property (@(posedge clk_i) disable iff (!enable || !phy_rst_ni)
    release_fall && stable_q == settle_q);

  // APB transfers as the port completes them
  logic apb_done;
  logic apb_ok_write;
  logic apb_ok_read;
  assign apb_done = psel_i && penable_i && pready_o;
  assign apb_ok_write = apb_done && pwrite_i && !pslverr_o;
  assign apb_ok_read = apb_done && !pwrite_i && !pslverr_o;

  // SETTLE as firmware programs it, back to 4 in a block reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settle_q <= StableW'(4);
    else if (apb_ok_write && paddr_i == 16'h0C0) settle_q <= pwdata_i[StableW-1:0];
  end

  logic [11:0] irq_enable_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) irq_enable_q <= '0;
    else if (apb_ok_write && paddr_i == 16'h018) irq_enable_q <= pwdata_i[11:0];
  end

  // With only error causes enabled, a rising interrupt means an error was
  // detected, and the restore has happened by the next cycle
  logic errors_only;
  assign errors_only = irq_enable_q != '0 && (irq_enable_q & ~ErrorCauses) == '0;

  RestoredAfterError: assert property (@(posedge clk_i) disable iff (!enable || !phy_rst_ni || !restore_check)
    $rose(irq_o) && errors_only |=> codes == committed_q)
    else fail("codes after a detected error differ from those at the end of the last window");

  always @(posedge clk_i) if (enable && restore_check && $rose(irq_o) && errors_only) restores_checked++;

  // Shadow lock. ACTIVATE locks the shadow. Seeing the shadow unlocked in
  // PATCH_STATUS, PATCH_SWAPPED or PATCH_REJECTED in IRQ_STATUS, a CANCEL,
  // a rising interrupt or a reset ends the lock as far as the ports tell.
  // The swap shows only in its interrupt, so a write accepted up to two
  // cycles before the interrupt rises is not counted.
  function automatic bit shadow_address(logic [ApbAw-1:0] addr);
    return (addr >= 16'h1008 && addr <= 16'h1014) || (addr >= 16'h1100 && addr < 16'h1180) ||
           (addr >= 16'h1800 && addr < 16'h2000);
  endfunction

  bit          locked = 1'b0;
  int          suspect_age = -1;
  logic [15:0] suspect_addr;

  always @(posedge clk_i) begin
    if (!rst_ni || !phy_rst_ni) begin
      locked = 1'b0;
      suspect_age = -1;
    end else if (enable) begin
      if ($rose(irq_o)) begin
        locked = 1'b0;
        suspect_age = -1;
      end
      if (suspect_age >= 0) begin
        suspect_age++;
        if (suspect_age > 2) begin
          fail($sformatf("shadow write to 0x%04h accepted while the shadow is locked", suspect_addr));
          suspect_age = -1;
        end
      end
      if (apb_done && pwrite_i && shadow_address(paddr_i) && locked) begin
        if (pslverr_o) locked_writes_refused++;
        else if (suspect_age < 0) begin
          suspect_age = 0;
          suspect_addr = paddr_i;
        end
      end
      if (apb_ok_write && paddr_i == 16'h1000) begin
        if (pwdata_i[1]) locked = 1'b0;
        else if (pwdata_i[0]) locked = 1'b1;
      end
      if (apb_ok_read && paddr_i == 16'h1004 && !prdata_o[11]) locked = 1'b0;
      if (apb_ok_read && paddr_i == 16'h014 && (prdata_o[5] || prdata_o[6])) locked = 1'b0;
    end
  end

endmodule
