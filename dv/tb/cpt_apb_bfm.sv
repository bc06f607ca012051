// APB4 master. Tasks are called at a rising edge and return at the edge that ends the access.

module cpt_apb_bfm #(
  parameter int unsigned AddrW = 16,
  parameter int unsigned DataW = 32
) (
  input  logic             clk_i,
  output logic             psel_o,
  output logic             penable_o,
  output logic             pwrite_o,
  output logic [AddrW-1:0] paddr_o,
  output logic [DataW-1:0] pwdata_o,
  output logic [3:0]       pstrb_o,
  output logic [2:0]       pprot_o,
  input  logic [DataW-1:0] prdata_i,
  input  logic             pready_i,
  input  logic             pslverr_i
);

  int unsigned max_wait = 64;
  int unsigned errors = 0;
  int unsigned accesses = 0;
  int unsigned last_waits = 0;
  int unsigned max_waits_seen = 0;
  bit          verbose = 1'b0;
  bit          allow_unknown = 1'b0;

  // The tasks set the next request at a rising edge and the outputs follow at the
  // falling edge, so they never race the block's flops and two back-to-back
  // accesses never leave two updates of one output in a time step.
  logic             req_sel = 1'b0;
  logic             req_enable = 1'b0;
  logic             req_write = 1'b0;
  logic [AddrW-1:0] req_addr = '0;
  logic [DataW-1:0] req_wdata = '0;
  logic [3:0]       req_strb = '0;
  logic [2:0]       req_prot = '0;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  always @(negedge clk_i) begin
    psel_o = req_sel;
    penable_o = req_enable;
    pwrite_o = req_write;
    paddr_o = req_addr;
    pwdata_o = req_wdata;
    pstrb_o = req_strb;
    pprot_o = req_prot;
  end

  function automatic void fail(string msg);
    errors++;
    $error("[apb] %s", msg);
  endfunction

  // Every call hands its transfer to the one process below and waits for it to
  // end. The simulator copies a task into each place that calls it, so the
  // calls are kept to a few lines and the transfer is written once. The
  // random read data and protection bits are drawn by the caller, from its own
  // random state.
  bit               call_pending = 1'b0;
  bit               call_write;
  bit               call_check;
  bit               call_expect_err;
  logic [AddrW-1:0] call_addr;
  logic [DataW-1:0] call_wdata;
  logic [3:0]       call_strb;
  logic [2:0]       call_prot;
  logic [DataW-1:0] call_rdata;
  bit               call_err;
  bit               call_timed_out;

  // One transfer. timed_out is set when pready stays low past max_wait.
  task automatic access(input bit write, input logic [AddrW-1:0] addr,
                        input logic [DataW-1:0] wdata, input logic [3:0] strb,
                        output logic [DataW-1:0] rdata, output bit err,
                        output bit timed_out);
    call_write = write;
    call_check = 1'b0;
    call_addr = addr;
    call_wdata = write ? wdata : DataW'($urandom);
    call_strb = write ? strb : 4'h0;
    call_prot = 3'($urandom);
    call_pending = 1'b1;
    wait (!call_pending);
    rdata = call_rdata;
    err = call_err;
    timed_out = call_timed_out;
  endtask

  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       input bit expect_err = 1'b0);
    call_write = 1'b1;
    call_check = 1'b1;
    call_expect_err = expect_err;
    call_addr = addr;
    call_wdata = data;
    call_strb = 4'hF;
    call_prot = 3'($urandom);
    call_pending = 1'b1;
    wait (!call_pending);
  endtask

  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      input bit expect_err = 1'b0);
    call_write = 1'b0;
    call_check = 1'b1;
    call_expect_err = expect_err;
    call_addr = addr;
    call_wdata = DataW'($urandom);
    call_strb = 4'h0;
    call_prot = 3'($urandom);
    call_pending = 1'b1;
    wait (!call_pending);
    data = call_rdata;
  endtask

  task automatic check(input logic [AddrW-1:0] addr, input logic [DataW-1:0] expected,
                       input logic [DataW-1:0] mask = '1, input string what = "");
    logic [DataW-1:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("read 0x%04h %s: 0x%08h, expected 0x%08h (mask 0x%08h)", addr, what, data,
                     expected, mask));
    end
  endtask

  // Transfers, started in the time step of the call and ended at the edge that
  // completes the access phase
  initial begin
    forever begin
      int unsigned waits;
      wait (call_pending);
      waits = 0;
      call_timed_out = 1'b0;
      req_sel = 1'b1;
      req_enable = 1'b0;
      req_write = call_write;
      req_addr = call_addr;
      req_wdata = call_wdata;
      req_strb = call_strb;
      req_prot = call_prot;
      @(posedge clk_i);
      req_enable = 1'b1;
      @(posedge clk_i);
      while (pready_i !== 1'b1) begin
        waits++;
        if (waits > max_wait) begin
          call_timed_out = 1'b1;
          break;
        end
        @(posedge clk_i);
      end
      call_rdata = prdata_i;
      call_err = (pslverr_i === 1'b1);
      last_waits = waits;
      if (waits > max_waits_seen) max_waits_seen = waits;
      accesses++;
      req_sel = 1'b0;
      req_enable = 1'b0;
      if (verbose) begin
        $display("[apb] %t %s 0x%04h %s 0x%08h err=%0d waits=%0d", $time,
                 call_write ? "WR" : "RD", call_addr, call_write ? "<-" : "->",
                 call_write ? call_wdata : call_rdata, call_err, waits);
      end

      // Checks of write and read
      if (call_check) begin
        if (call_timed_out) begin
          fail($sformatf("%s 0x%04h: no pready within %0d wait states",
                         call_write ? "write" : "read", call_addr, max_wait));
        end else if (call_err != call_expect_err) begin
          if (call_write) begin
            fail($sformatf("write 0x%04h data 0x%08h: PSLVERR %0d, expected %0d", call_addr,
                           call_wdata, call_err, call_expect_err));
          end else begin
            fail($sformatf("read 0x%04h: PSLVERR %0d, expected %0d", call_addr, call_err,
                           call_expect_err));
          end
        end else if (!call_write && !call_err && !allow_unknown && $isunknown(call_rdata)) begin
          fail($sformatf("read 0x%04h: unknown read data 0x%08h", call_addr, call_rdata));
        end
      end
      call_pending = 1'b0;
    end
  end

  initial verbose = $test$plusargs("APB_TRACE");

  always @(posedge clk_i) begin
    if (verbose) begin
      $display("[apb] %t psel %b penable %b pready %b addr %h", $time, psel_o, penable_o, pready_i, paddr_o);
    end
  end

  // Master-side protocol
  ApbSetupThenAccess: assert property (@(posedge clk_i) psel_o && !penable_o |=> psel_o && penable_o)
    else fail("setup phase not followed by access phase");

  ApbEnableAfterSetup: assert property (@(posedge clk_i) $rose(penable_o) |-> $past(psel_o && !penable_o))
    else fail("penable rose without a setup phase");

  ApbEnableNeedsSel: assert property (@(posedge clk_i) penable_o |-> psel_o)
    else fail("penable without psel");

  ApbStableWhileWaiting: assert property (@(posedge clk_i)
    psel_o && penable_o && !pready_i |=> psel_o && penable_o && $stable(paddr_o) && $stable(pwrite_o) &&
    $stable(pwdata_o) && $stable(pstrb_o))
    else fail("request changed while waiting");

  ApbReadyKnown: assert property (@(posedge clk_i) psel_o && penable_o |-> !$isunknown(pready_i))
    else fail("pready unknown in an access phase");

  ApbErrKnown: assert property (@(posedge clk_i) psel_o && penable_o && pready_i |-> !$isunknown(pslverr_i))
    else fail("pslverr unknown at the end of an access");

endmodule
