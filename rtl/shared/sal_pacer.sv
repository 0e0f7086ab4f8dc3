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
  localparam logic signed [BUCKET_W-1:0] BUCKET_FULL = BUCKET_W'(FRAME_WIRE_MAX << FRACTION_W);
  localparam logic [15:0] FRAME_FIXED_BYTES = 16'(HDR_BYTES + WIRE_OVERHEAD_BYTES);

  logic        [BUCKET_W-1:0] bucket_raw_q;
  logic signed [BUCKET_W-1:0] bucket_q;
  logic signed [BUCKET_W-1:0] pace_rate;
  logic signed [BUCKET_W-1:0] bucket_d;
  logic signed [BUCKET_W-1:0] bucket_refill;
  logic signed [BUCKET_W-1:0] bucket_refill_spent;
  logic signed [BUCKET_W-1:0] bucket_full_spent;
  logic signed [BUCKET_W-1:0] frame_cost;
  logic                       refill_over;
  logic                       bucket_en;

  // FRAME COST
  assign frame_cost = signed'(BUCKET_W'({16'(frame_len) + FRAME_FIXED_BYTES, {FRACTION_W{1'b0}}}));
  assign pace_rate = signed'(BUCKET_W'(cfg_pace_rate));

  // REFILL AND SPEND
  // The capped and uncapped results are formed side by side so the cap
  // compare and the spend subtract never sit in series.
  assign bucket_refill = bucket_q + pace_rate;
  assign bucket_refill_spent = bucket_q + pace_rate - frame_cost;
  assign bucket_full_spent = BUCKET_FULL - frame_cost;
  assign refill_over = bucket_refill > BUCKET_FULL;

  always_comb begin
    if (frame_start) begin
      bucket_d = refill_over ? bucket_full_spent : bucket_refill_spent;
    end else begin
      bucket_d = refill_over ? BUCKET_FULL : bucket_refill;
    end
  end

  // A full bucket holds still, so an idle block moves no flop here.
  assign bucket_en = frame_start || ((bucket_q != BUCKET_FULL) && (cfg_pace_rate != '0));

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
