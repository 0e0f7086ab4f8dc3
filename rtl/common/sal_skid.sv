// Two-entry skid buffer with a registered ready.
module sal_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             skid_push;
  logic             skid_pop;
  logic             main_load;
  logic             main_valid_q;
  logic             main_valid_d;
  logic [WIDTH-1:0] main_data_q;
  logic             spare_valid_q;
  logic             spare_valid_d;
  logic [WIDTH-1:0] spare_data_q;
  logic             in_ready_q;

  // HANDSHAKE
  assign skid_push = in_valid & in_ready_q;
  assign skid_pop = main_valid_q & out_ready;
  assign in_ready = in_ready_q;
  assign out_valid = main_valid_q;
  assign out_data = main_data_q;

  // NEXT STATE
  // The output entry refills from the spare entry first, so order is kept.
  assign main_load = ~main_valid_q | out_ready;
  assign main_valid_d = main_load ? (spare_valid_q | skid_push) : 1'b1;
  assign spare_valid_d = spare_valid_q ? ~out_ready : (skid_push & ~main_load);

  // OUTPUT ENTRY
  sal_reg u_main_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (skid_push | skid_pop),
      .d    (main_valid_d),
      .q    (main_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(WIDTH)
  ) u_main_data (
      .clk(clk),
      .en (main_load & (spare_valid_q | skid_push)),
      .d  (spare_valid_q ? spare_data_q : in_data),
      .q  (main_data_q)
  );

  // SPARE ENTRY
  sal_reg u_spare_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (skid_push | skid_pop),
      .d    (spare_valid_d),
      .q    (spare_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(WIDTH)
  ) u_spare_data (
      .clk(clk),
      .en (skid_push & ~main_load),
      .d  (in_data),
      .q  (spare_data_q)
  );

  sal_reg #(
      .RESET_VALUE(1'b1)
  ) u_in_ready (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (skid_push | skid_pop),
      .d    (~spare_valid_d),
      .q    (in_ready_q)
  );

endmodule
