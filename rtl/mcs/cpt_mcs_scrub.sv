// Patrol scrubber
//
// An interval timer lets the scrubber make one offer every SCRUB_INTERVAL
// cycles, and the offer stays up until intake takes it. The address is a
// retried scrub first, then the head of the two-entry SCRUB_ON_CE queue, then
// the patrol walk from SCRUB_START to SCRUB_END. Intake answers a retry one
// stage after the take, so the last taken address is kept for it, and a retry
// that meets a tick becomes the offer of that tick.

module cpt_mcs_scrub
  import cpt_mcs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Scrub requests for corrected host reads
    input logic  ce_valid_i,
    input addr_t ce_addr_i,

    // Offer to intake
    output logic  scrub_valid_o,
    output addr_t scrub_addr_o,
    input  logic  scrub_take_i,
    input  logic  scrub_retry_i,

    output logic ev_scrub_pass_o
);

  `include "cpt_mcs_assert.svh"

  localparam int unsigned CeDepth = 2;
  localparam int unsigned CeCntW = $clog2(CeDepth + 1);
  localparam int unsigned IntervalW = 24;

  typedef enum logic [1:0] {
    SrcRetry,
    SrcCe,
    SrcWalk
  } src_e;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic  [IntervalW-1:0] timer_q;
  logic  [IntervalW-1:0] timer_d;
  logic                  offer_valid_q;
  logic                  offer_valid_d;
  addr_t                 offer_addr_q;
  addr_t                 offer_addr_d;
  src_e                  offer_src_q;
  src_e                  offer_src_d;
  addr_t                 walk_q;
  addr_t                 walk_d;
  addr_t [  CeDepth-1:0] ce_addr_q;
  addr_t [  CeDepth-1:0] ce_addr_d;
  logic  [   CeCntW-1:0] ce_count_q;
  logic  [   CeCntW-1:0] ce_count_d;
  logic                  retry_valid_q;
  logic                  retry_valid_d;
  addr_t                 retry_addr_q;
  addr_t                 retry_addr_d;
  addr_t                 last_addr_q;
  logic                  last_valid_q;
  logic                  pass_q;
  logic                  pass_d;

  logic                  active;
  logic                  tick;
  logic                  take;
  logic                  ce_pop;
  logic  [   CeCntW-1:0] ce_kept;
  logic                  retry_pending;
  addr_t                 retry_addr;
  logic                  offer_load;

  // ---------------------------------------------------------------------------
  // Interval timer
  // ---------------------------------------------------------------------------

  // Counts down from SCRUB_INTERVAL and ticks at one, so a value of 0 or 1
  // ticks every cycle. It rests at the interval while there is nothing to do.
  assign active = cfg_i.scrub_en || ce_count_q != '0 || retry_valid_q;
  assign tick   = active && timer_q <= IntervalW'(1);

  always_comb begin
    if (!active || tick) begin
      timer_d = cfg_i.scrub_interval;
    end else begin
      timer_d = timer_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Offer
  // ---------------------------------------------------------------------------

  assign take       = scrub_take_i && offer_valid_q;
  assign offer_load = tick && !offer_valid_q;

  always_comb begin
    offer_valid_d = offer_valid_q && !take;
    offer_addr_d  = offer_addr_q;
    offer_src_d   = offer_src_q;
    if (offer_load) begin
      if (retry_pending) begin
        offer_valid_d = 1'b1;
        offer_addr_d  = retry_addr;
        offer_src_d   = SrcRetry;
      end else if (ce_count_q != '0) begin
        offer_valid_d = 1'b1;
        offer_addr_d  = ce_addr_q[0];
        offer_src_d   = SrcCe;
      end else begin  // only SCRUB_EN can have made this tick
        offer_valid_d = 1'b1;
        offer_addr_d  = walk_q;
        offer_src_d   = SrcWalk;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  // Compared on the register, beside the increment rather than behind it
  logic walk_outside;

  assign walk_outside = walk_q < cfg_i.scrub_start || walk_q > cfg_i.scrub_end;

  always_comb begin
    walk_d = walk_q;
    pass_d = 1'b0;
    if (!cfg_i.scrub_en) begin
      walk_d = cfg_i.scrub_start;
    end else if (take && offer_src_q == SrcWalk) begin
      if (walk_q >= cfg_i.scrub_end) begin
        walk_d = cfg_i.scrub_start;
        pass_d = 1'b1;
      end else begin
        walk_d = walk_q + 1'b1;
      end
    end

    // A range written while the walk runs restarts it at its first address
    if (cfg_i.scrub_en && walk_outside) begin
      walk_d = cfg_i.scrub_start;
    end
  end

  // ---------------------------------------------------------------------------
  // SCRUB_ON_CE queue and retry
  // ---------------------------------------------------------------------------

  // A request that finds both entries in use is dropped
  assign ce_pop  = take && offer_src_q == SrcCe;
  assign ce_kept = ce_count_q - CeCntW'(ce_pop);

  always_comb begin
    ce_addr_d  = ce_addr_q;
    ce_count_d = ce_kept;
    if (ce_pop) ce_addr_d[0] = ce_addr_q[1];
    if (ce_valid_i && ce_kept < CeCntW'(CeDepth)) begin
      ce_addr_d[ce_kept[0]] = ce_addr_i;
      ce_count_d            = ce_kept + 1'b1;
    end
  end

  // A retry names the last address taken, whatever its source. It arrives
  // the cycle after the take, when no offer is up, and no other offer is made
  // while it waits, so one slot holds every retry in order. The slot empties
  // when its address is loaded into the offer, which keeps it until the take,
  // so a take never clears a retry that came after the load.
  assign retry_pending = retry_valid_q || scrub_retry_i;
  assign retry_addr    = scrub_retry_i ? last_addr_q : retry_addr_q;

  always_comb begin
    retry_valid_d = retry_pending && !offer_load;
    retry_addr_d  = retry_addr;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q       <= '0;
      offer_valid_q <= 1'b0;
      offer_addr_q  <= '0;
      offer_src_q   <= SrcWalk;
      walk_q        <= '0;
      ce_addr_q     <= '0;
      ce_count_q    <= '0;
      retry_valid_q <= 1'b0;
      retry_addr_q  <= '0;
      last_addr_q   <= '0;
      last_valid_q  <= 1'b0;
      pass_q        <= 1'b0;
    end else begin
      timer_q       <= timer_d;
      offer_valid_q <= offer_valid_d;
      offer_addr_q  <= offer_addr_d;
      offer_src_q   <= offer_src_d;
      walk_q        <= walk_d;
      ce_addr_q     <= ce_addr_d;
      ce_count_q    <= ce_count_d;
      retry_valid_q <= retry_valid_d;
      retry_addr_q  <= retry_addr_d;
      pass_q        <= pass_d;
      if (take) begin
        last_addr_q  <= offer_addr_q;
        last_valid_q <= 1'b1;
      end
    end
  end

  assign scrub_valid_o   = offer_valid_q;
  assign scrub_addr_o    = offer_addr_q;
  assign ev_scrub_pass_o = pass_q;

  // Only the scrub fields of cfg_i are read
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `CPT_MCS_ASSERT(OfferHeldUntilTaken, scrub_valid_o && !scrub_take_i |=> scrub_valid_o && $stable
                                       (scrub_addr_o))
  `CPT_MCS_ASSERT(TakeNeedsOffer, scrub_take_i |-> scrub_valid_o)
  `CPT_MCS_ASSERT(RetryNeedsTake, scrub_retry_i |-> last_valid_q)
  `CPT_MCS_ASSERT(RetryFollowsTake, scrub_retry_i |-> $past(take))
  `CPT_MCS_ASSERT(CeQueueBound, ce_count_q <= CeCntW'(CeDepth))

  // Retry slot of one
  `CPT_MCS_ASSERT(RetrySlotFree, scrub_retry_i |-> !retry_valid_q)
  `CPT_MCS_ASSERT(RetryWaitsWithoutOffer, retry_pending |-> !offer_valid_q)
  `CPT_MCS_ASSERT(RetryOfferedFirst,
                  offer_load && retry_pending |=> scrub_valid_o && offer_src_q == SrcRetry)

  // No retried address dropped: it waits in the slot or becomes the offer
  `CPT_MCS_ASSERT(RetryNotDropped,
                  retry_pending |=> retry_valid_q ? retry_addr_q == $past(retry_addr)
                  : scrub_valid_o && offer_src_q == SrcRetry && scrub_addr_o == $past(retry_addr))

  `CPT_MCS_ASSERT_KNOWN(ScrubValidKnown, scrub_valid_o)
  `CPT_MCS_ASSERT_KNOWN(ScrubPassKnown, ev_scrub_pass_o)

  `CPT_MCS_COVER(CoverCeDropped, ce_valid_i && ce_kept == CeCntW'(CeDepth))
  `CPT_MCS_COVER(CoverRetryReoffered, take && offer_src_q == SrcRetry)
  `CPT_MCS_COVER(CoverRetryAtTick, scrub_retry_i && offer_load)
  `CPT_MCS_COVER(CoverWalkWraps, ev_scrub_pass_o)

endmodule
