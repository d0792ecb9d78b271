// =============================================================================
// crn_sched_stat_if.sv : status and error events for the registers
// =============================================================================

interface crn_sched_stat_if;
  import crn_sched_pkg::*;

  // Queue occupancy and request classes at allocation, [0] read, [1] write
  logic [RQ_COUNT_WIDTH-1:0] rq_count;
  logic [WQ_COUNT_WIDTH-1:0] wq_count;
  logic [1:0]                alloc_hit;
  logic [1:0]                alloc_miss;
  logic [1:0]                alloc_conflict;

  // Mode
  logic                      write_mode;

  // Block state
  logic                      idle;
  logic [NUM_RANKS-1:0]      rank_closed;
  logic                      vrr_open;

  // Dropped requests, [0] read, [1] write
  logic [1:0]                drop;
  logic [RANK_WIDTH-1:0]     drop_rank [2];
  logic [TAG_WIDTH-1:0]      drop_tag  [2];

  // Maintenance errors
  logic                      urgent_late;
  logic                      maint_rank_off;
  logic [RANK_WIDTH-1:0]     maint_rank;

  modport regs(
      input rq_count,
      input wq_count,
      input alloc_hit,
      input alloc_miss,
      input alloc_conflict,
      input write_mode,
      input idle,
      input rank_closed,
      input drop,
      input drop_rank,
      input drop_tag,
      input urgent_late,
      input maint_rank_off,
      input maint_rank
  );

  modport rq(
      output rq_count
  );

  modport wq(
      output wq_count
  );

  modport hazard(
      output alloc_hit,
      output alloc_miss,
      output alloc_conflict
  );

  modport pick(
      output write_mode
  );

  modport top(
      output idle,
      output rank_closed,
      output drop,
      output drop_rank,
      output drop_tag
  );

  modport maint(
      input  write_mode,
      output vrr_open,
      output urgent_late,
      output maint_rank_off,
      output maint_rank
  );
endinterface
