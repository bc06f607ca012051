// Descriptor queue at four entries against a reference queue with issue times

module cpt_pat_queue_fv
  import cpt_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input desc_t      desc_i,
  input logic       cap_valid_i,
  input logic [7:0] timeout_i,
  input logic       err_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = 2;
  localparam int unsigned TimeW = 10;

  typedef logic [PtrW:0] count_t;

  typedef struct packed {
    desc_kind_e       kind;
    logic             first;
    logic             last;
    logic [TimeW-1:0] issued;
    logic             discard;
  } entry_t;

  desc_t head;
  logic  head_discard;
  logic  pop;
  logic  busy;
  logic  no_desc;
  logic  overflow;
  logic  timeout;

  cpt_pat_queue #(
    .Depth(Depth)
  ) u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .desc_i        (desc_i),
    .cap_valid_i   (cap_valid_i),
    .timeout_i     (timeout_i),
    .err_i         (err_i),
    .head_o        (head),
    .head_discard_o(head_discard),
    .pop_o         (pop),
    .busy_o        (busy),
    .no_desc_o     (no_desc),
    .overflow_o    (overflow),
    .timeout_o     (timeout)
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

  // Reference queue, written from the specification
  entry_t [Depth-1:0] model_q;
  logic [PtrW-1:0]    model_rd_q;
  logic [PtrW-1:0]    model_wr_q;
  count_t             model_count_q;
  count_t             model_count_d;
  logic [TimeW-1:0]   now_q;
  entry_t             model_head;
  logic               model_empty;
  logic               model_full;
  logic               model_pop;
  logic               model_push;
  logic               model_expire;
  logic [TimeW-1:0]   head_age;

  assign model_head = model_q[model_rd_q];
  assign model_empty = model_count_q == '0;
  assign model_full = model_count_q == count_t'(Depth);
  assign head_age = now_q - model_head.issued;
  assign model_pop = cap_valid_i && !model_empty;
  assign model_push = desc_i.valid && desc_i.kind != DescWrite && (!model_full || model_pop);
  assign model_expire = !model_empty && !model_pop && head_age > TimeW'(timeout_i);

  always_comb begin
    model_count_d = model_count_q;
    if (model_expire) begin
      model_count_d = '0;
    end else if (model_pop) begin
      model_count_d = model_count_d - 1'b1;
    end
    if (model_push) begin
      model_count_d = model_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_rd_q <= '0;
      model_wr_q <= '0;
      model_count_q <= '0;
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      model_count_q <= model_count_d;
      if (model_expire) begin
        model_rd_q <= model_wr_q;
      end else if (model_pop) begin
        model_rd_q <= model_rd_q + 1'b1;
      end
      if (model_push) begin
        model_wr_q <= model_wr_q + 1'b1;
      end
    end
  end

  // An error marks every descriptor still due, including one pushed in its cycle
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (err_i) begin
        model_q[i].discard <= 1'b1;
      end
    end
    if (model_push) begin
      model_q[model_wr_q] <= '{kind: desc_i.kind, first: desc_i.first, last: desc_i.last,
                               issued: now_q, discard: err_i};
    end
  end

  // Occupied slots of the reference
  logic [Depth-1:0] occupied;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      occupied[i] = count_t'(PtrW'(i - model_rd_q)) < model_count_q;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni && !init_q) begin
      // Captures pop the oldest descriptor, in order, each exactly once
      assert (head.valid == !model_empty);
      assert (busy == !model_empty);
      assert (pop == model_pop);
      assert (no_desc == (cap_valid_i && model_empty));
      if (!model_empty) begin
        assert (head.kind == model_head.kind);
        assert (head.first == model_head.first);
        assert (head.last == model_head.last);
        assert (head_discard == model_head.discard);
      end

      // Nothing lost: a push is refused only when full and not popping
      assert (overflow == (desc_i.valid && desc_i.kind != DescWrite && model_full && !model_pop));

      // Time-out exactly when the head has waited past the limit
      assert (timeout == model_expire);

      // Invariants for the induction
      assert (u_dut.rd_ptr_q == model_rd_q);
      assert (u_dut.wr_ptr_q == model_wr_q);
      assert (u_dut.count_q == model_count_q);
      assert (model_count_q <= count_t'(Depth));
      assert (PtrW'(model_wr_q - model_rd_q) == model_count_q[PtrW-1:0]);
      assert (u_dut.now_q == now_q[8:0]);
      if (!model_empty) begin
        assert (u_dut.head_q == u_dut.entry_q[model_rd_q]);
      end
      for (int unsigned i = 0; i < Depth; i++) begin
        if (occupied[i]) begin
          assert (u_dut.entry_q[i].kind == model_q[i].kind);
          assert (u_dut.entry_q[i].first == model_q[i].first);
          assert (u_dut.entry_q[i].last == model_q[i].last);
          assert (u_dut.entry_q[i].time_stamp == model_q[i].issued[8:0]);
          assert (TimeW'(now_q - model_q[i].issued) <= TimeW'(256));
          if (model_q[i].discard) begin
            assert (PtrW'(i - model_rd_q) < u_dut.discard_q);
          end else begin
            assert (PtrW'(i - model_rd_q) >= u_dut.discard_q);
          end
        end
      end
      assert (u_dut.discard_q <= model_count_q);

      // Younger entries sit behind older ones
      for (int unsigned o = 1; o < Depth; o++) begin
        if (count_t'(o) < model_count_q) begin
          assert (TimeW'(now_q - model_q[PtrW'(model_rd_q + o)].issued) <
                  TimeW'(now_q - model_q[PtrW'(model_rd_q + o - 1)].issued));
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni && !init_q) begin
      cover (model_full && model_pop && model_push);
      cover (timeout && model_count_q == count_t'(2));
      cover (head_discard && pop && model_count_q == count_t'(3));
      cover (err_i && model_push && model_pop && model_count_q == count_t'(2));
    end
  end

endmodule
