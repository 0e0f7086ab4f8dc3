// PSN window and ring limit arithmetic of the packages, checked over the whole 24-bit space.
module sal_window_formal
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input logic                   clk,
    input psn_t                   base,
    input psn_t                   cumack,
    input psn_t                   psn,
    input psn_t                   other,
    input psn_t                   consumer,
    input logic [RING_LOG2_W-1:0] ring_log2
);

  localparam logic [PSN_W:0] SPACE = 1 << PSN_W;
  localparam logic [PSN_W:0] HALF = 1 << (PSN_W - 1);
  localparam psn_t SWEEP_LEAD = psn_t'((WINDOW_BLOCKS - 1) * BLOCK_PSNS);

  // Reference arithmetic in 25 bits, with the modulo written out
  function automatic logic [PSN_W:0] distance(input psn_t from, input psn_t to);
    return ({1'b0, to} + SPACE - {1'b0, from}) % SPACE;
  endfunction

  function automatic psn_t floor64(input psn_t value);
    return psn_t'((value / BLOCK_PSNS) * BLOCK_PSNS);
  endfunction

  function automatic logic not_before(input psn_t a, input psn_t b);
    return distance(b, a) < HALF;
  endfunction

  logic [PSN_W+1:0] entries;
  psn_t             limit;
  logic [PSN_W:0]   ahead;
  logic             psn_sendable;
  logic other_sendable;
  logic base_at_or_after;
  logic psn_not_before_base;

  assign psn_sendable        = distance(floor64(cumack), psn) < WINDOW_PSNS;
  assign other_sendable      = distance(floor64(cumack), other) < WINDOW_PSNS;
  assign base_at_or_after    = distance(cumack, base) < WINDOW_PSNS;
  assign psn_not_before_base = not_before(psn, base);
  assign entries             = (PSN_W + 2)'(1) << ring_log2;
  assign limit               = consumer + psn_t'(entries);
  assign ahead               = distance(consumer, base);

  always_comb begin
    // BLOCK HELPERS
    assert (block_base(psn) == floor64(psn));
    assert (block_idx(psn) == BLOCK_IDX_W'((psn / BLOCK_PSNS) % WINDOW_BLOCKS));
    assert (block_base(psn) + psn_t'(psn % BLOCK_PSNS) == psn);

    // WINDOW
    assert (in_window(base, psn) == (distance(floor64(base), psn) < WINDOW_PSNS));

    // ORDER
    assert (psn_before(
        psn, other
    ) == ((distance(
        psn, other
    ) >= 1) && (distance(
        psn, other
    ) < HALF)));
    assert (!(psn_before(psn, other) && psn_before(other, psn)));
    assert (!psn_before(psn, psn));
    assert (psn_before(psn, psn + 1'b1));

    // BLOCK SLOTS INSIDE ONE WINDOW
    if (in_window(
            base, psn
        ) && in_window(
            base, other
        ) && (block_idx(
            psn
        ) == block_idx(
            other
        ))) begin
      assert (block_base(psn) == block_base(other));
    end

    // A PSN the source may send lies in the window of every receiver whose
    // base is at or after the cumulative ACK, unless the receiver already has it.
    if (psn_sendable && base_at_or_after && psn_not_before_base) begin
      assert (in_window(base, psn));
    end

    // Two PSNs the source may send at once never share a block slot.
    if (psn_sendable && other_sendable && (block_idx(psn) == block_idx(other))) begin
      assert (block_base(psn) == block_base(other));
    end

    // RING LIMIT
    // The registered limit gives the same answers as offsets from the
    // consumer PSN.
    assume ((ring_log2 >= RING_LOG2_W'(RING_LOG2_MIN)) && (ring_log2 <= RING_LOG2_W'(RING_LOG2_MAX)));
    assert (at_limit(
        psn, limit, ring_log2
    ) == ((distance(
        consumer, psn
    ) >= entries) && (distance(
        consumer, psn
    ) < HALF)));
    assert (ack_limited(
        base, limit, ring_log2
    ) == ((ahead < HALF) && ((PSN_W + 2)'(ahead) + (PSN_W + 2)'(WINDOW_PSNS) > entries)));

    // Released PSN of a segment beyond the window
    if (psn_sendable) begin
      assert (not_before(cumack, block_base(psn) - SWEEP_LEAD));
      assert (distance(block_base(psn) - SWEEP_LEAD, cumack) < WINDOW_PSNS);
    end
  end

endmodule
