// Patch manager banks: the active overlay and CAM banks are never written, and
// the shadow is frozen while it is locked for verification and swap

module cpt_patch_fv
  import cpt_pkg::*;
  import cpt_patch_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input sub_req_t                      sub_req_i,
  input logic [1:0][31:0]              bank_rdata_i,
  input logic                          fetch_en_i,
  input logic [OvlAw-1:0]              fetch_addr_i,
  input logic [NumCand-1:0][RomAw-1:0] cam_key_i,
  input logic                          seq_safe_i,
  input logic                          win_idle_i,
  input logic                          wb_empty_i,
  input err_t                          err_i,
  input logic                          in_patched_i
);

  typedef cam_entry_t [CamEntries-1:0] cam_bank_t;

  sub_rsp_t                    sub_rsp;
  logic [1:0]                  bank_en;
  logic [1:0]                  bank_we;
  logic [1:0][OvlAw-1:0]       bank_addr;
  logic [1:0][31:0]            bank_wdata;
  logic [WordW-1:0]            fetch_data;
  cam_result_t [NumCand-1:0]   cam_result;
  logic                        swap;
  logic [PatchEvFallback:0]    evt;

  cpt_patch u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .sub_req_i   (sub_req_i),
    .sub_rsp_o   (sub_rsp),
    .bank_en_o   (bank_en),
    .bank_we_o   (bank_we),
    .bank_addr_o (bank_addr),
    .bank_wdata_o(bank_wdata),
    .bank_rdata_i(bank_rdata_i),
    .fetch_en_i  (fetch_en_i),
    .fetch_addr_i(fetch_addr_i),
    .fetch_data_o(fetch_data),
    .cam_key_i   (cam_key_i),
    .cam_result_o(cam_result),
    .seq_safe_i  (seq_safe_i),
    .win_idle_i  (win_idle_i),
    .wb_empty_i  (wb_empty_i),
    .swap_o      (swap),
    .err_i       (err_i),
    .in_patched_i(in_patched_i),
    .evt_o       (evt)
  );

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Active bank as seen from the swap pulses
  logic            active_q;
  logic            locked_q;
  patch_header_t   header_q;
  cam_bank_t       shadow_cam_q;
  cam_bank_t       active_cam_q;
  logic            swap_q;
  logic            locked;

  assign locked = u_dut.state_q == PatchVerify || u_dut.state_q == PatchPending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      locked_q <= 1'b0;
      swap_q <= 1'b0;
    end else begin
      active_q <= active_q ^ swap;
      locked_q <= locked;
      swap_q <= swap;
    end
  end

  always_ff @(posedge clk_i) begin
    header_q <= u_dut.header_q;
    shadow_cam_q <= u_dut.u_cam.cam_q[!active_q];
    active_cam_q <= u_dut.u_cam.cam_q[active_q];
  end

  // Properties
  always_comb begin
    if (rst_ni && !init_q) begin
      // The active overlay bank serves fetches only
      assert (!bank_we[active_q]);
      assert (bank_en[active_q] == fetch_en_i);
      if (fetch_en_i) begin
        assert (bank_addr[active_q] == fetch_addr_i);
      end

      // The active CAM bank keeps its entries, also in the cycle after a swap
      if (!swap_q && !locked_q) begin
        assert (u_dut.u_cam.cam_q[active_q] == active_cam_q);
      end
      if (swap_q) begin
        assert (u_dut.u_cam.cam_q[active_q] == shadow_cam_q);
      end

      // While locked nothing reaches the shadow bank, its CAM bank or the header
      if (locked) begin
        assert (bank_we == '0);
        assert (!u_dut.cam_wr_en);
      end
      if (locked_q) begin
        assert (u_dut.header_q == header_q);
        assert (u_dut.u_cam.cam_q[active_q] == (swap_q ? shadow_cam_q : active_cam_q));
        if (!swap_q) begin
          assert (u_dut.u_cam.cam_q[!active_q] == shadow_cam_q);
        end
      end

      // Swap only at a safe point, from a locked and verified shadow
      if (swap) begin
        assert (seq_safe_i && win_idle_i && wb_empty_i);
        assert (u_dut.state_q == PatchPending);
      end

      // Invariant for the induction
      assert (u_dut.active_q == active_q);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni && !init_q) begin
      cover (u_dut.state_q == PatchVerify);
      cover (bank_we[!active_q] && !locked);
      cover (sub_rsp.ready && sub_rsp.err && locked);
      cover (swap && fetch_en_i);
    end
  end

endmodule
