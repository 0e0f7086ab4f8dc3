// TOP-LEVEL TESTS
// Each test is a task of the environment, chosen by +TEST=<name>. A new test
// needs its include here and its item in the case below.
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

task automatic run_test(input string name);
  case (name)
    "stream": test_stream();
    "backpressure": test_backpressure();
    "rx_drops": test_rx_drops();
    "reset": test_reset();
    "disable": test_disable();
    "window_wrap": test_window_wrap();
    "control_burst": test_control_burst();
    "loss": test_loss();
    "tree": test_tree();
    "goodput": test_goodput();
    "repair": test_repair();
    "repair_loss": test_repair_loss();
    "idle": test_idle();
    "idle_readmit": test_idle_readmit();
    "ack_load": test_ack_load();
    "wrap_burst": test_wrap_burst();
    "lost_confirm": test_lost_confirm();
    "expiry_repair": test_expiry_repair();
    "silent_child": test_silent_child();
    "rejoin": test_rejoin();
    "released_nack": test_released_nack();
    "disable_writes": test_disable_writes();
    "error_repair": test_error_repair();
    "release_hold": test_release_hold();
    "aggr_reset": test_aggr_reset();
    "stream_probes": test_stream_probes();
    "latency_shares": test_latency_shares();
    "lost_final_ack": test_lost_final_ack();
    "root_rejoin": test_root_rejoin();
    "readmit_tail": test_readmit_tail();
    "window_ahead": test_window_ahead();
    "ring_limit": test_ring_limit();
    "long_outage": test_long_outage();
    "subtree_readmit": test_subtree_readmit();
    "sync_sweep": test_sync_sweep();
    "probe_idle": test_probe_idle();
    "multi_group_ack_rate": test_multi_group_ack_rate();
    "registers": test_registers();
    "reopen_holdoff": test_reopen_holdoff();
    "stop_backpressure": test_stop_backpressure();
    default: begin
      fail($sformatf("no test named '%s' among the tests of sal_tests.svh", name));
      $fatal(1, "TEST FAILED");
    end
  endcase
endtask
