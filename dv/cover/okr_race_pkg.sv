// Same-cycle requests seen by the cover bind modules, for the router tests that must hit them.
package okr_race_pkg;

  // COUNTER CLEAR AGAINST AN INCREMENT
  // The port register block registers its events once before the counters, so a clear loses
  // the event of the cycle before its own at the block's inputs and counts its own cycle's.
  int counter_port = -1;  // none watched
  int unsigned counter_cause = 0;
  int unsigned counter_races = 0;  // an increment in the cycle of a clear
  int unsigned counter_window_races = 0;  // and in the cycle before
  longint unsigned counter_events = 0;
  longint unsigned counter_expect = 0;  // from the first clear

  // IRQ_STATUS W1C AGAINST A SET
  bit irq_watch = 1'b0;
  int unsigned irq_races = 0;
  bit [31:0] irq_expect = '0;  // cause bits 20 to 1

  // LOG_LOST WRITE AGAINST A LOST RECORD
  bit lost_watch = 1'b0;
  int unsigned lost_races = 0;
  longint unsigned lost_records = 0;
  longint unsigned lost_expect = 0;  // from the first write

endpackage
