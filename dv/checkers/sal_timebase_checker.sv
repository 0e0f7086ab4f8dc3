// Assertions bound to every sal_timebase.
module sal_timebase_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 6:0] cfg_prescale,
    input logic        tick_us,
    input logic [15:0] now_us
);

  // Starts off: a reset that is already low at time zero from a random start
  // reaches the flops only at the first clock edge.
  logic       checks_on = 1'b0;
  logic [7:0] cycles_since_tick;
  logic       period_known;
  logic [6:0] prescale_at_tick;
  logic       prescale_steady;
  logic [7:0] period;

  // Assertions sample this flop instead of the reset, which the flops of the
  // design take asynchronously.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // Period tracking, valid only while the prescale holds still
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_tick <= '0;
      period_known      <= 1'b0;
      prescale_at_tick  <= '0;
    end else if (tick_us) begin
      cycles_since_tick <= 8'd1;
      period_known      <= 1'b1;
      prescale_at_tick  <= cfg_prescale;
    end else begin
      if (cycles_since_tick != 8'hff) begin
        cycles_since_tick <= cycles_since_tick + 8'd1;
      end
      if (cfg_prescale != prescale_at_tick) begin
        period_known <= 1'b0;
      end
    end
  end

  assign prescale_steady = period_known && cfg_prescale == prescale_at_tick;
  assign period = {1'b0, cfg_prescale} + 8'd1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!checks_on);

  // TICK PERIOD
  a_tick_period :
  assert property (tick_us && prescale_steady |-> cycles_since_tick == period);

  a_tick_not_late :
  assert property (!tick_us && prescale_steady |-> cycles_since_tick < period);

  a_tick_pulse :
  assert property (tick_us && cfg_prescale != '0 |=> !tick_us);

  // MICROSECOND COUNT
  a_now_steps_on_tick :
  assert property (tick_us |=> now_us == $past(now_us) + 16'd1);

  a_now_still_between_ticks :
  assert property (!tick_us |=> $stable(now_us));

endmodule
