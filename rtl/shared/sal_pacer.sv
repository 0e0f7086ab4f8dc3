// Token bucket in wire bytes that holds the source below line rate.
module sal_pacer
  import sal_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [PACE_W-1:0] cfg_pace_rate,  // wire bytes per cycle, 8.8 fixed point
    input  logic              frame_start,
    input  len_t              frame_len,
    output logic              pace_ok
);

  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned BUCKET_W = 22;
  localparam int unsigned FRAME_WIRE_MAX = HDR_BYTES + SEG_BYTES_MAX + WIRE_OVERHEAD_BYTES;
  localparam int unsigned FRAME_FIXED_BYTES = HDR_BYTES + WIRE_OVERHEAD_BYTES;
  localparam logic signed [BUCKET_W-1:0] BUCKET_FULL = BUCKET_W'(FRAME_WIRE_MAX << FRACTION_W);
  localparam logic signed [BUCKET_W-1:0] FIXED_COST = BUCKET_W'(FRAME_FIXED_BYTES << FRACTION_W);
  localparam int unsigned RATE_W = PACE_W + 2 * BUCKET_W;

  logic        [BUCKET_W-1:0] bucket_raw_q;
  logic signed [BUCKET_W-1:0] bucket_q;
  logic signed [BUCKET_W-1:0] bucket_d;
  logic signed [BUCKET_W-1:0] bucket_refill;
  logic signed [BUCKET_W-1:0] bucket_refill_spent;
  logic signed [BUCKET_W-1:0] bucket_full_spent;
  logic signed [BUCKET_W-1:0] payload_cost;
  logic                       spend_q;
  len_t                       spend_len_q;
  logic                       refill_over;
  logic                       bucket_en;

  // RATE TERMS
  logic        [  PACE_W-1:0] rate_q;
  logic signed [BUCKET_W-1:0] rate;
  logic signed [BUCKET_W-1:0] refill_limit_q;  // bucket level above which a refill caps
  logic signed [BUCKET_W-1:0] spend_rate_q;  // refill less the fixed bytes of a frame
  logic signed [BUCKET_W-1:0] refill_limit_d;
  logic signed [BUCKET_W-1:0] spend_rate_d;

  // The rate terms follow PACE_RATE one cycle late, so no add of the
  // register value sits in front of the bucket update.
  assign rate = signed'(BUCKET_W'(cfg_pace_rate));
  assign refill_limit_d = BUCKET_FULL - rate;
  assign spend_rate_d = rate - FIXED_COST;

  sal_reg #(
      .WIDTH      (RATE_W),
      .RESET_VALUE({PACE_W'(0), BUCKET_FULL, -FIXED_COST})
  ) u_rate (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cfg_pace_rate != rate_q),
      .d    ({cfg_pace_rate, refill_limit_d, spend_rate_d}),
      .q    ({rate_q, refill_limit_q, spend_rate_q})
  );

  // FRAME CHARGE
  // A frame is charged in the cycle after it starts, because the start comes
  // late from the frame engine and would otherwise be steered in front of
  // the adders. The next frame cannot start before the charge lands.
  sal_reg u_spend (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (frame_start || spend_q),
      .d    (frame_start),
      .q    (spend_q)
  );

  sal_reg_nr #(
      .WIDTH(LEN_W)
  ) u_spend_len (
      .clk(clk),
      .en (frame_start),
      .d  (frame_len),
      .q  (spend_len_q)
  );

  // REFILL AND SPEND
  // The cap compare and the three sums are formed side by side, and only the
  // final select depends on them.
  assign payload_cost = signed'(BUCKET_W'({spend_len_q, {FRACTION_W{1'b0}}}));
  assign bucket_refill = bucket_q + signed'(BUCKET_W'(rate_q));
  assign bucket_refill_spent = bucket_q + spend_rate_q - payload_cost;
  assign bucket_full_spent = BUCKET_FULL - FIXED_COST - payload_cost;
  assign refill_over = bucket_q > refill_limit_q;

  always_comb begin
    if (spend_q) begin
      bucket_d = refill_over ? bucket_full_spent : bucket_refill_spent;
    end else begin
      bucket_d = refill_over ? BUCKET_FULL : bucket_refill;
    end
  end

  // A full bucket holds still, so an idle block moves no flop here.
  assign bucket_en = spend_q || ((bucket_q != BUCKET_FULL) && (rate_q != '0));

  sal_reg #(
      .WIDTH      (BUCKET_W),
      .RESET_VALUE(BUCKET_FULL)
  ) u_bucket (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (bucket_en),
      .d    (unsigned'(bucket_d)),
      .q    (bucket_raw_q)
  );

  assign bucket_q = signed'(bucket_raw_q);

  assign pace_ok  = !bucket_q[BUCKET_W-1];

endmodule
