// =============================================================================
// crn_sched_event_if.sv : error status and counters of the registers
// =============================================================================

interface crn_sched_event_if;
  import crn_sched_pkg::*;

  // Register file: ERR_STATUS clear and IRQ_EN
  logic         [NUM_ERRORS-1:0] status_clear;
  logic         [NUM_ERRORS-1:0] irq_en;

  // Event unit: error state and counter values
  logic         [NUM_ERRORS-1:0] status;
  err_capture_t                  capture;
  event_count_t                  count        [NUM_EVENT_COUNTERS];

  modport regs(
      output status_clear,
      output irq_en,
      input  status,
      input  capture,
      input  count
  );

  modport events(
      input  status_clear,
      input  irq_en,
      output status,
      output capture,
      output count
  );
endinterface
