// Per-group window state of the receive tracker and its out-of-window sweep.
module sal_tracker_groups
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic          [GROUPS-1:0]                    regs_groups_close,
    input  group_update_t                                 pipe_groups_update,
    output mode_e         [GROUPS-1:0]                    groups_mode,
    output psn_t          [GROUPS-1:0]                    groups_base,
    output psn_t          [GROUPS-1:0]                    groups_high,
    output epoch_t        [GROUPS-1:0]                    groups_epoch,
    output epoch_t        [GROUPS-1:0]                    groups_run,
    output logic          [GROUPS-1:0]                    groups_error,
    output block_mask_t   [GROUPS-1:0]                    groups_live,
    output prefix_t       [GROUPS-1:0][WINDOW_BLOCKS-1:0] groups_prefix,
    output logic                                          groups_sweep_active,
    output group_t                                        groups_sweep_group,
    output psn_t                                          groups_sweep_target
);

  group_update_t update;

  assign update = pipe_groups_update;

  // GROUP STATE
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic                     hit;
    logic [$bits(mode_e)-1:0] mode_q;

    assign hit = update.valid && (update.group == group_t'(g));

    sal_reg #(
        .WIDTH      ($bits(mode_e)),
        .RESET_VALUE(MODE_CLOSED)
    ) u_mode (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (hit && update.mode_en),
        .d    (update.mode),
        .q    (mode_q)
    );

    assign groups_mode[g] = mode_e'(mode_q);

    sal_reg #(
        .WIDTH(PSN_W)
    ) u_base (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (hit && update.base_en),
        .d    (update.base),
        .q    (groups_base[g])
    );

    sal_reg #(
        .WIDTH(PSN_W)
    ) u_high (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (hit && update.high_en),
        .d    (update.high),
        .q    (groups_high[g])
    );

    // RUN COUNT
    // The run count steps in the cycle after the enable bit falls and with
    // every stop, and a close sets the epoch to it. Items are marked stale
    // against the run count, so a group enabled again before the tracker
    // handles its close still sees every old item as old. Closes that wait
    // together are handled once, and the epoch then moves by more than one.
    logic run_stop;

    assign run_stop = hit && update.epoch_step && !update.epoch_run;

    sal_reg #(
        .WIDTH(EPOCH_W)
    ) u_run (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (regs_groups_close[g] || run_stop),
        .d    (groups_run[g] + EPOCH_W'(regs_groups_close[g]) + EPOCH_W'(run_stop)),
        .q    (groups_run[g])
    );

    sal_reg #(
        .WIDTH(EPOCH_W)
    ) u_epoch (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (hit && update.epoch_step),
        .d    (update.epoch_run ? groups_run[g] : groups_epoch[g] + 1'b1),
        .q    (groups_epoch[g])
    );

    sal_reg u_error (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (hit && (update.error_set || update.error_clear)),
        .d    (update.error_set),
        .q    (groups_error[g])
    );

    // BLOCK SUMMARY
    for (genvar k = 0; k < WINDOW_BLOCKS; k++) begin : g_block
      logic block_clear;
      logic block_write;

      assign block_clear = hit && update.block_clear[k];
      assign block_write = hit && update.block_write && (update.block == block_idx_t'(k));

      // A block that leaves the window is cleared even when it was also written.
      sal_reg u_live (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (block_clear || block_write),
          .d    (!block_clear),
          .q    (groups_live[g][k])
      );

      sal_reg #(
          .WIDTH(PREFIX_W)
      ) u_prefix (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (block_clear || block_write),
          .d    (block_clear ? '0 : update.prefix),
          .q    (groups_prefix[g][k])
      );
    end
  end

  // SWEEP
  sal_reg u_sweep_active (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (update.valid && (update.sweep_start || update.sweep_stop)),
      .d    (update.sweep_start),
      .q    (groups_sweep_active)
  );

  sal_reg #(
      .WIDTH(GROUP_W + PSN_W)
  ) u_sweep_job (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (update.valid && update.sweep_start),
      .d    ({update.group, update.sweep_target}),
      .q    ({groups_sweep_group, groups_sweep_target})
  );

endmodule
