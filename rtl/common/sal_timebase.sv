// Microsecond prescaler and free-running microsecond count.
module sal_timebase (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [ 6:0] cfg_prescale,  // cycles per microsecond minus one
    output logic        tick_us,
    output logic [15:0] now_us         // steps in the cycle after tick_us
);

  logic [ 6:0] prescale_count_q;
  logic        prescale_wrap;
  logic        tick_q;
  logic [15:0] now_us_q;

  // A lowered prescale wraps at once instead of running out the old count.
  assign prescale_wrap = prescale_count_q >= cfg_prescale;

  // PRESCALER
  sal_reg #(
      .WIDTH(7)
  ) u_prescale_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (prescale_wrap ? 7'd0 : prescale_count_q + 7'd1),
      .q    (prescale_count_q)
  );

  sal_reg u_tick (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (prescale_wrap | tick_q),
      .d    (prescale_wrap),
      .q    (tick_q)
  );

  // MICROSECOND COUNT
  sal_reg #(
      .WIDTH(16)
  ) u_now_us (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (tick_q),
      .d    (now_us_q + 16'd1),
      .q    (now_us_q)
  );

  assign tick_us = tick_q;
  assign now_us  = now_us_q;

endmodule
