// Cover points of the transmit scheduler.
module sal_sched_cover
  import sal_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              pick_start,
    input logic              pick_commit,
    input logic              pick_pop,
    input logic              pick_decide,
    input logic              pick_abort,
    input logic              pop_drop,
    input logic              pop_found,
    input logic [GROUPS-1:0] eligible,
    input logic [GROUPS-1:0] repair_pending,
    input logic [GROUPS-1:0] parked,
    input logic [GROUPS-1:0] no_room,
    input logic [GROUPS-1:0] credited,
    input logic [GROUPS-1:0] owed,
    input logic [GROUPS-1:0] enabled,
    input logic [GROUPS-1:0] error_stopped,
    input logic              error_valid,
    input logic              job_valid,
    input logic              job_ready,
    input logic              job_last,
    input logic              job_repair,
    input logic              job_withdraw
);

  // PICK
  c_repair_ahead_of_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    pick_pop && ((eligible & ~repair_pending) != '0));

  c_pick_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) pick_decide && pick_abort);

  c_repair_pop_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) pop_drop);

  c_job_offer_held :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready);

  c_job_last :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready && job_last);

  // ROOM AND WITHDRAWN OFFERS
  c_passed_over_for_room :
  cover property (@(posedge clk) disable iff (!rst_n) pick_commit && (no_room != '0));

  c_room_credit_capped :
  cover property (@(posedge clk) disable iff (!rst_n) pick_start && ((no_room & ~credited) != '0));

  c_owed_without_room :
  cover property (@(posedge clk) disable iff (!rst_n) (owed & no_room) != '0);

  c_offer_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) job_withdraw && !job_repair);

  c_repair_offer_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) job_withdraw && job_repair);

  c_found_pop_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) pop_drop && pop_found);

  // PARKING AND ERRORS
  c_group_parked :
  cover property (@(posedge clk) disable iff (!rst_n) (parked & enabled) != '0);

  c_parked_beside_eligible :
  cover property (@(posedge clk) disable iff (!rst_n) ((parked & enabled) != '0) && (eligible != '0));

  c_error_stops_group :
  cover property (@(posedge clk) disable iff (!rst_n) error_valid);

  c_stopped_beside_running :
  cover property (@(posedge clk) disable iff (!rst_n) ((error_stopped & enabled) != '0) && (eligible != '0));

endmodule
