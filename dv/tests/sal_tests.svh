// TOP-LEVEL TESTS
// Each test is a task of the environment, chosen by +TEST=<name>. A new test
// needs its include here and its item in the case below. Every test is forked,
// so that Verilator compiles it as a function of its own rather than into one
// function holding every test.
`include "sal_test_stream.svh"
`include "sal_test_backpressure.svh"
`include "sal_test_rx_drops.svh"
`include "sal_test_reset.svh"
`include "sal_test_disable.svh"
`include "sal_test_window_wrap.svh"
`include "sal_test_control_burst.svh"
`include "sal_test_loss.svh"
`include "sal_test_tree.svh"
`include "sal_test_goodput.svh"
`include "sal_test_repair.svh"
`include "sal_test_repair_loss.svh"
`include "sal_test_repair_full.svh"
`include "sal_test_idle.svh"
`include "sal_test_idle_readmit.svh"
`include "sal_test_ack_load.svh"
`include "sal_test_wrap_burst.svh"
`include "sal_test_lost_confirm.svh"
`include "sal_test_expiry_repair.svh"
`include "sal_test_silent_child.svh"
`include "sal_test_rejoin.svh"
`include "sal_test_released_nack.svh"
`include "sal_test_disable_writes.svh"
`include "sal_test_error_repair.svh"
`include "sal_test_release_hold.svh"
`include "sal_test_aggr_reset.svh"
`include "sal_test_stream_probes.svh"
`include "sal_test_latency_shares.svh"
`include "sal_test_lost_final_ack.svh"
`include "sal_test_root_rejoin.svh"
`include "sal_test_readmit_tail.svh"
`include "sal_test_window_ahead.svh"
`include "sal_test_ring_limit.svh"
`include "sal_test_long_outage.svh"
`include "sal_test_subtree_readmit.svh"
`include "sal_test_sync_sweep.svh"
`include "sal_test_probe_idle.svh"
`include "sal_test_multi_group_ack_rate.svh"
`include "sal_test_registers.svh"
`include "sal_test_reopen_holdoff.svh"
`include "sal_test_stop_backpressure.svh"
`include "sal_test_write_error.svh"
`include "sal_test_sweep_order.svh"
`include "sal_test_ack_after_burst.svh"
`include "sal_test_disable_queued_ack.svh"
`include "sal_test_reopen_sync.svh"
`include "sal_test_mac_stall.svh"
`include "sal_test_stale_control.svh"
`include "sal_test_disable_release.svh"
`include "sal_test_slow_group.svh"
`include "sal_test_read_depth.svh"
`include "sal_test_read_groups.svh"
`include "sal_test_data_order.svh"
`include "sal_test_doorbell_last.svh"
`include "sal_test_buffer_mix.svh"
`include "sal_test_buffer_repair.svh"
`include "sal_test_rx_mix.svh"
`include "sal_test_slow_quads.svh"
`include "sal_test_slow_reads.svh"
`include "sal_test_late_slots.svh"
`include "sal_test_disable_offered.svh"
`include "sal_test_epoch_wrap_source.svh"
`include "sal_test_sync_ack.svh"
`include "sal_test_epoch_wrap.svh"
`include "sal_test_epoch_acks.svh"
`include "sal_test_reopen_own_nack.svh"
`include "sal_test_reopen_quick.svh"
`include "sal_test_reopen_source_ack.svh"
`include "sal_test_late_reads.svh"
`include "sal_test_late_random.svh"
`include "sal_test_late_again.svh"
`include "sal_test_claim_room.svh"

task automatic run_test(input string name);
  case (name)
    "stream": fork test_stream(); join_none
    "backpressure": fork test_backpressure(); join_none
    "rx_drops": fork test_rx_drops(); join_none
    "reset": fork test_reset(); join_none
    "disable": fork test_disable(); join_none
    "window_wrap": fork test_window_wrap(); join_none
    "control_burst": fork test_control_burst(); join_none
    "loss": fork test_loss(); join_none
    "tree": fork test_tree(); join_none
    "goodput": fork test_goodput(); join_none
    "repair": fork test_repair(); join_none
    "repair_loss": fork test_repair_loss(); join_none
    "repair_full": fork test_repair_full(); join_none
    "idle": fork test_idle(); join_none
    "idle_readmit": fork test_idle_readmit(); join_none
    "ack_load": fork test_ack_load(); join_none
    "wrap_burst": fork test_wrap_burst(); join_none
    "lost_confirm": fork test_lost_confirm(); join_none
    "expiry_repair": fork test_expiry_repair(); join_none
    "silent_child": fork test_silent_child(); join_none
    "rejoin": fork test_rejoin(); join_none
    "released_nack": fork test_released_nack(); join_none
    "disable_writes": fork test_disable_writes(); join_none
    "error_repair": fork test_error_repair(); join_none
    "release_hold": fork test_release_hold(); join_none
    "aggr_reset": fork test_aggr_reset(); join_none
    "stream_probes": fork test_stream_probes(); join_none
    "latency_shares": fork test_latency_shares(); join_none
    "lost_final_ack": fork test_lost_final_ack(); join_none
    "root_rejoin": fork test_root_rejoin(); join_none
    "readmit_tail": fork test_readmit_tail(); join_none
    "window_ahead": fork test_window_ahead(); join_none
    "ring_limit": fork test_ring_limit(); join_none
    "long_outage": fork test_long_outage(); join_none
    "subtree_readmit": fork test_subtree_readmit(); join_none
    "sync_sweep": fork test_sync_sweep(); join_none
    "probe_idle": fork test_probe_idle(); join_none
    "multi_group_ack_rate": fork test_multi_group_ack_rate(); join_none
    "registers": fork test_registers(); join_none
    "reopen_holdoff": fork test_reopen_holdoff(); join_none
    "stop_backpressure": fork test_stop_backpressure(); join_none
    "write_error": fork test_write_error(); join_none
    "sweep_order": fork test_sweep_order(); join_none
    "ack_after_burst": fork test_ack_after_burst(); join_none
    "disable_queued_ack": fork test_disable_queued_ack(); join_none
    "reopen_sync": fork test_reopen_sync(); join_none
    "mac_stall": fork test_mac_stall(); join_none
    "stale_control": fork test_stale_control(); join_none
    "disable_release": fork test_disable_release(); join_none
    "slow_group": fork test_slow_group(); join_none
    "read_depth": fork test_read_depth(); join_none
    "read_groups": fork test_read_groups(); join_none
    "data_order": fork test_data_order(); join_none
    "doorbell_last": fork test_doorbell_last(); join_none
    "buffer_mix": fork test_buffer_mix(); join_none
    "buffer_repair": fork test_buffer_repair(); join_none
    "rx_mix": fork test_rx_mix(); join_none
    "rx_run": fork test_rx_run(); join_none
    "slow_quads": fork test_slow_quads(); join_none
    "slow_reads": fork test_slow_reads(); join_none
    "late_slots": fork test_late_slots(); join_none
    "disable_offered": fork test_disable_offered(); join_none
    "epoch_wrap_source": fork test_epoch_wrap_source(); join_none
    "sync_ack": fork test_sync_ack(); join_none
    "epoch_wrap": fork test_epoch_wrap(); join_none
    "epoch_acks": fork test_epoch_acks(); join_none
    "reopen_own_nack": fork test_reopen_own_nack(); join_none
    "reopen_quick": fork test_reopen_quick(); join_none
    "reopen_source_ack": fork test_reopen_source_ack(); join_none
    "late_reads": fork test_late_reads(); join_none
    "late_random": fork test_late_random(); join_none
    "late_again": fork test_late_again(); join_none
    "claim_room": fork test_claim_room(); join_none
    default: begin
      fail($sformatf("no test named '%s' among the tests of sal_tests.svh", name));
      $fatal(1, "TEST FAILED");
    end
  endcase
  wait fork;
endtask
