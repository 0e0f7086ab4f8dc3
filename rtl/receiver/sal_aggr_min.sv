// Child minimum of the aggregator's table, taken in two stages by pairs.
module sal_aggr_min
  import sal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // GROUP EVENTS
    input logic [GROUPS-1:0] regs_min_grp_reset,  // open or close
    input psn_t [GROUPS-1:0] send_min_limit,

    // RESULT OF STAGE C
    input logic                  table_min_valid,
    input group_t                table_min_group,
    input logic   [CHILDREN-1:0] table_min_counted,
    input psn_t   [CHILDREN-1:0] table_min_acks,

    // CHILD MINIMUM
    output psn_t [GROUPS-1:0] min_table_child_min,
    output logic [GROUPS-1:0] min_table_child_valid,
    output logic [GROUPS-1:0] min_table_child_behind,
    output logic [GROUPS-1:0] min_table_busy
);

  typedef struct packed {
    logic valid;
    psn_t value;
  } candidate_t;

  function automatic candidate_t earlier_of(input candidate_t a, input candidate_t b);
    return (b.valid && (!a.valid || psn_earlier(b.value, a.value))) ? b : a;
  endfunction

  // Earliest of four from all six compares at once, so stage M1 holds one
  // compare in depth. Ties go to the lower index.
  function automatic candidate_t earliest_of_four(input candidate_t [3:0] four);
    logic       [3:0][3:0] beats;
    logic       [3:0]      winner;
    candidate_t            result;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        beats[i][j] = 1'b1;
      end
    end
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        beats[i][j] = four[i].valid &&
            (!four[j].valid || !psn_earlier(four[j].value, four[i].value));
        beats[j][i] = !beats[i][j];
      end
    end
    result = '0;
    for (int i = 0; i < 4; i++) begin
      winner[i] = &beats[i];
      result = result | (winner[i] ? four[i] : '0);
    end
    result.valid = four[0].valid || four[1].valid || four[2].valid || four[3].valid;
    return result;
  endfunction

  // STAGE M1
  logic                        m1_valid_q;
  group_t                      m1_group_q;
  candidate_t [  CHILDREN-1:0] m1_candidates_d;
  candidate_t [  CHILDREN-1:0] m1_candidates_q;
  candidate_t [CHILDREN/4-1:0] m1_quads;

  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      m1_candidates_d[c].valid = table_min_counted[c];
      m1_candidates_d[c].value = table_min_acks[c];
    end
  end

  sal_reg #(
      .WIDTH(1)
  ) u_m1_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (table_min_valid || m1_valid_q),
      .d    (table_min_valid && !regs_min_grp_reset[table_min_group]),
      .q    (m1_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W + $bits(m1_candidates_d))
  ) u_m1 (
      .clk(clk),
      .en (table_min_valid),
      .d  ({table_min_group, m1_candidates_d}),
      .q  ({m1_group_q, m1_candidates_q})
  );

  always_comb begin
    for (int q = 0; q < CHILDREN / 4; q++) begin
      m1_quads[q] = earliest_of_four(m1_candidates_q[4*q+:4]);
    end
  end

  // STAGE M2
  logic                        m2_valid_q;
  group_t                      m2_group_q;
  candidate_t [CHILDREN/4-1:0] m2_quads_q;
  candidate_t                  m2_result;

  sal_reg #(
      .WIDTH(1)
  ) u_m2_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (m1_valid_q || m2_valid_q),
      .d    (m1_valid_q && !regs_min_grp_reset[m1_group_q]),
      .q    (m2_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W + $bits(m1_quads))
  ) u_m2 (
      .clk(clk),
      .en (m1_valid_q),
      .d  ({m1_group_q, m1_quads}),
      .q  ({m2_group_q, m2_quads_q})
  );

  assign m2_result = earlier_of(m2_quads_q[0], m2_quads_q[1]);

  // CHILD MINIMUM PER GROUP
  psn_t [GROUPS-1:0] child_min_q;
  logic [GROUPS-1:0] child_valid_q;
  logic [GROUPS-1:0] child_behind_d;
  logic [GROUPS-1:0] child_behind_q;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic min_here;

    assign min_here = m2_valid_q && (m2_group_q == group_t'(g));

    sal_reg #(
        .WIDTH(PSN_W + 1)
    ) u_child_min (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (min_here || regs_min_grp_reset[g]),
        .d    (regs_min_grp_reset[g] ? '0 : {m2_result.value, m2_result.valid}),
        .q    ({child_min_q[g], child_valid_q[g]})
    );

    assign child_behind_d[g] = child_valid_q[g] && psn_earlier(child_min_q[g], send_min_limit[g]);

    assign min_table_child_min[g] = child_min_q[g];
    assign min_table_child_valid[g] = child_valid_q[g];
    assign min_table_busy[g] = (m1_valid_q && (m1_group_q == group_t'(g))) || min_here;
  end

  // Whether the child minimum is behind the limit follows one cycle later
  sal_reg #(
      .WIDTH(GROUPS)
  ) u_child_behind (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (child_behind_d != child_behind_q),
      .d    (child_behind_d),
      .q    (child_behind_q)
  );

  assign min_table_child_behind = child_behind_q;

endmodule
