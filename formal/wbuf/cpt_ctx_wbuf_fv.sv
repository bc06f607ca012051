// Write buffer against a reference queue: order, no loss, no duplicate, drop

module cpt_ctx_wbuf_fv
  import cpt_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
  input logic             commit_i,
  input logic             drop_i,
  input wb_wr_t           wb_wr_i,
  input wb_rd_t           wb_rd_i,
  input sub_req_t         res_req_i,
  input logic [31:0]      ram_rdata_i
);

  localparam int unsigned SlotW = WbPtrW - 1;

  typedef logic [WbPtrW-1:0] ptr_t;

  typedef struct packed {
    wb_kind_e         kind;
    logic [ResAw-1:0] addr;
    logic [31:0]      data;
  } entry_t;

  logic             wb_wr_ready;
  ureg_rsp_t        wb_rd_rsp;
  logic             wb_empty;
  stat_wr_t         stat_wr;
  sub_rsp_t         res_rsp;
  logic             ram_en;
  logic             ram_we;
  logic [ResAw-1:0] ram_addr;
  logic [31:0]      ram_wdata;

  cpt_ctx_wbuf u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .commit_i     (commit_i),
    .drop_i       (drop_i),
    .wb_wr_i      (wb_wr_i),
    .wb_wr_ready_o(wb_wr_ready),
    .wb_rd_i      (wb_rd_i),
    .wb_rd_rsp_o  (wb_rd_rsp),
    .wb_empty_o   (wb_empty),
    .stat_wr_o    (stat_wr),
    .res_req_i    (res_req_i),
    .res_rsp_o    (res_rsp),
    .ram_en_o     (ram_en),
    .ram_we_o     (ram_we),
    .ram_addr_o   (ram_addr),
    .ram_wdata_o  (ram_wdata),
    .ram_rdata_i  (ram_rdata_i)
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

  // Inputs
  always_comb begin
    if (wb_wr_i.valid) begin
      assume (wb_wr_i.kind inside {WbRam, WbStatus, WbIrq});
    end
  end

  // Reference queue, written from the specification
  entry_t [WbDepth-1:0] model_q;
  ptr_t model_drain_q;
  ptr_t model_commit_q;
  ptr_t model_write_q;
  ptr_t model_write_next;
  logic take;
  logic drained;
  logic model_due;
  entry_t model_head;

  logic up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  assign take = wb_wr_i.valid && wb_wr_ready;
  assign drained = ram_we || stat_wr.valid;
  assign model_due = model_drain_q != model_commit_q;
  assign model_head = model_q[model_drain_q[SlotW-1:0]];
  assign model_write_next = model_write_q + ptr_t'(take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_drain_q <= '0;
      model_commit_q <= '0;
      model_write_q <= '0;
    end else begin
      model_drain_q <= model_drain_q + ptr_t'(model_due);
      if (drop_i) begin
        model_write_q <= model_commit_q;
      end else begin
        model_write_q <= model_write_next;
        if (commit_i) begin
          model_commit_q <= model_write_next;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      model_q[model_write_q[SlotW-1:0]] <= '{kind: wb_wr_i.kind, addr: wb_wr_i.addr,
                                             data: wb_wr_i.data};
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // Committed entries leave one per cycle, in order, and nothing else leaves
      assert (drained == model_due);
      assert (!(ram_we && stat_wr.valid));
      if (ram_we) begin
        assert (model_head.kind == WbRam);
        assert (ram_addr == model_head.addr);
        assert (ram_wdata == model_head.data);
        assert (ram_en);
      end
      if (stat_wr.valid) begin
        assert (model_head.kind != WbRam);
        assert (stat_wr.kind == model_head.kind);
        assert (stat_wr.data == model_head.data);
      end

      // No overflow, and a write is taken whenever there is room
      assert (ptr_t'(model_write_q - model_drain_q) <= ptr_t'(WbDepth));
      assert (wb_wr_ready == (up_q && ptr_t'(model_write_q - model_drain_q) != ptr_t'(WbDepth)));
      assert (wb_empty == (model_write_q == model_drain_q));

      // Invariants tying the unit to the reference, for the induction
      assert (u_dut.active_q == up_q);
      assert (u_dut.drain_ptr_q == model_drain_q);
      assert (u_dut.commit_ptr_q == model_commit_q);
      assert (u_dut.write_ptr_q == model_write_q);
      assert (ptr_t'(model_commit_q - model_drain_q) <=
              ptr_t'(model_write_q - model_drain_q));
      for (int unsigned i = 0; i < WbDepth; i++) begin
        if (u_dut.occupied[i]) begin
          assert (u_dut.entry_q[i] == model_q[i]);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (!wb_wr_ready && up_q && !drop_i);
      cover (ram_we && model_commit_q != model_write_q);
      cover (stat_wr.valid && stat_wr.kind == WbIrq);
      cover (drop_i && model_commit_q != model_write_q && model_drain_q != model_commit_q);
    end
  end

endmodule
