// =============================================================================
// crn_tb_sched.sv : command scheduler bus-functional model
// =============================================================================

module crn_tb_sched
  import crn_tb_pkg::*;
(
    input  logic                        clk,
    input  int                          cycle,
    output logic [           1:0]       act_valid,
    output logic [           1:0][ 1:0] act_rank,
    output logic [           1:0][ 4:0] act_bank,
    output logic [           1:0][17:0] act_row,
    output logic [FLAT_BANKS-1:0]       pending_banks,
    input  logic                        req_valid,
    output logic                        req_ready,
    input  logic                        req_urgent,
    input  logic [           2:0]       req_cmd,
    input  logic [           1:0]       req_rank,
    input  logic [          31:0]       req_banks,
    input  logic [FLAT_BANKS-1:0]       blocked,
    output bit                          act_injected
);

  // ---------------------------------------------------------------------------
  // Settings written by the tests
  // ---------------------------------------------------------------------------
  int                     traffic;
  logic            [ 3:0] rank_mask;
  int                     arrival_permille;
  int                     burst_max;
  int                     burst_permille;
  int                     accept_permille;
  int                     urgent_mode;
  int                     hammer_bank;
  int                     hammer_left;
  bit                     inject_req;
  int                     inject_rank;
  int                     inject_bank;
  int                     inject_row;

  // Banks shown pending with nothing queued, so no ACT goes to them
  logic [FLAT_BANKS-1:0]  pend_extra;

  // The lanes and the ready output are combinational, so everything they
  // read is written at the rising edge by the step below, never by a test
  // process. A write or a force from a test process makes the simulator
  // evaluate the design's logic behind the lanes a second time in each
  // cycle. Tests ask through the tasks further down, at a rising edge, and
  // the step takes the request at that edge, as it would a nonblocking write.
  int                     ready_mode;
  int                     ready_set;
  bit                     ready_new;

  // Lanes set by a test, in place of the model's own, for as long as
  // drive_en is set
  bit                     drive_en;
  logic            [ 1:0] drive_valid;
  logic            [ 1:0] [ 1:0] drive_rank;
  logic            [ 1:0] [ 4:0] drive_bank;
  logic            [ 1:0] [17:0] drive_row;
  bit                     drive_injected;
  bit                     drive_en_set;
  logic            [ 1:0] drive_valid_set;
  logic            [ 1:0] [ 1:0] drive_rank_set;
  logic            [ 1:0] [ 4:0] drive_bank_set;
  logic            [ 1:0] [17:0] drive_row_set;
  bit                     drive_injected_set;

  // Injected lane-0 ACT, latched with the request
  int                     inj_rank_q;
  int                     inj_bank_q;
  int                     inj_row_q;

  // Ready held low and the urgent count held at zero, the way a scheduler
  // that breaks the urgent rule would. Armed at an edge, the hold starts in
  // the first cycle that shows the armed kind of urgent request (HOLD_URGENT
  // any, HOLD_URGENT_REF a refresh) and lasts hold_len cycles, or until a
  // stop when hold_len is -1.
  localparam int HOLD_URGENT = 1;
  localparam int HOLD_URGENT_REF = 2;

  int                     hold_arm;
  int                     hold_len;
  int                     hold_left;
  int                     hold_arm_set;
  int                     hold_len_set;
  bit                     hold_new;
  bit                     hold_stop;
  logic                   hold_fire;
  logic                   holding;

  // Rows of hot banks put on the lanes in the tracker tests, copied from the
  // tracker tests' row patterns at every edge while hot_on is set
  bit                     hot_on;
  bit                     hot_valid         [FLAT_BANKS];
  logic            [17:0] hot_row           [FLAT_BANKS];

  // ---------------------------------------------------------------------------
  // Queues and bank state
  // ---------------------------------------------------------------------------
  int                     queue             [FLAT_BANKS];
  bit                     head_hit          [FLAT_BANKS];
  int                     last_act          [FLAT_BANKS];
  bit                     cand_valid        [     LANES];
  int                     cand_bank         [     LANES];
  logic            [17:0] cand_row          [     LANES];
  bit                     inject_now;
  int                     withhold_left;
  bit                     accept_q;
  int                     urgent_count;
  int                     urgent_target;
  longint unsigned        rng;
  bit                     debug;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  int                     n_act;
  int                     n_act_hit;
  int                     n_attempt;
  int                     n_attempt_blocked;
  int                     n_attempt_refresh;
  int                     n_urgent_accept;
  int                     n_accept;
  int                     max_urgent_wait;

  // ---------------------------------------------------------------------------
  // Ready and lane gating
  // ---------------------------------------------------------------------------
  logic                   intent_plain;
  logic                   intent;
  logic                   closed;

  function automatic bit in_intent(input int f);
    return intent && ((f >> 5) == int'(req_rank)) && req_banks[f&(BANKS-1)];
  endfunction

  always_comb begin
    intent_plain = (ready_mode == READY_COOP) || (ready_mode == READY_HIGH) ||
        ((ready_mode == READY_RANDOM) && (withhold_left == 0));
    intent = req_valid && (req_urgent || intent_plain);
    // Only the target banks must be closed, so a one-bank VRR does not wait
    // for the other banks of its set
    closed = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if (req_banks[b] && (cycle < last_act[int'(req_rank)*BANKS+b] + T_RC)) closed = 1'b0;
    end
    hold_fire = (hold_arm != 0) && req_valid && req_urgent &&
        ((hold_arm == HOLD_URGENT) || cmd_is_ref(int'(req_cmd)));
    holding = (hold_left != 0) || hold_fire;
    if (holding) req_ready = 1'b0;
    else if (ready_mode == READY_HIGH) req_ready = 1'b1;
    else if (!req_valid || !closed) req_ready = 1'b0;
    else if (req_urgent) req_ready = (urgent_count + 1 >= urgent_target);
    else req_ready = intent_plain && ((ready_mode == READY_COOP) || accept_q);

    for (int l = 0; l < LANES; l++) begin
      act_valid[l] = cand_valid[l] && !blocked[cand_bank[l]] && !in_intent(cand_bank[l]);
      act_rank[l]  = 2'(cand_bank[l] >> 5);
      act_bank[l]  = 5'(cand_bank[l] & (BANKS - 1));
      act_row[l]   = cand_row[l];
    end
    if (inject_now) begin
      act_valid[0] = 1'b1;
      act_rank[0]  = 2'(inj_rank_q);
      act_bank[0]  = 5'(inj_bank_q);
      act_row[0]   = 18'(inj_row_q);
    end
    act_injected = inject_now;
    if (drive_en) begin
      act_valid    = drive_valid;
      act_rank     = drive_rank;
      act_bank     = drive_bank;
      act_row      = drive_row;
      act_injected = drive_injected;
    end
    if (hot_on) begin
      for (int l = 0; l < LANES; l++) begin
        if ((l == 0) && act_injected) act_row[l] = 18'(inj_row_q);
        else if (hot_valid[int'(act_rank[l])*BANKS+int'(act_bank[l])]) begin
          act_row[l] = hot_row[int'(act_rank[l])*BANKS+int'(act_bank[l])];
        end else act_row[l] = cand_row[l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests of the tests
  // ---------------------------------------------------------------------------
  task automatic set_ready(input int mode);
    ready_set = mode;
    ready_new = 1'b1;
  endtask

  task automatic set_drive(input bit en, input logic [1:0] valid, input logic [1:0][1:0] rank,
                           input logic [1:0][4:0] bank, input logic [1:0][17:0] row,
                           input bit injected);
    drive_en_set       = en;
    drive_valid_set    = valid;
    drive_rank_set     = rank;
    drive_bank_set     = bank;
    drive_row_set      = row;
    drive_injected_set = injected;
  endtask

  task automatic arm_hold(input int kind, input int len);
    hold_arm_set = kind;
    hold_len_set = len;
    hold_new     = 1'b1;
  endtask

  // The hold ends after the cycle in which this is called
  task automatic stop_hold();
    hold_stop = 1'b1;
  endtask

  function automatic int rand_below(input int n);
    rng = rng_step(rng);
    return rng_pick(rng, n);
  endfunction

  function automatic int pick_target();
    if (urgent_mode == URGENT_EXACT) return URGENT_MAX;
    return 1 + rand_below(URGENT_MAX);
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng               = rng_seed(seed, 1);
    debug             = $test$plusargs("DEBUG_SCHED");
    traffic           = TRAFFIC_IDLE;
    rank_mask         = '0;
    arrival_permille  = 0;
    ready_mode        = READY_COOP;
    burst_max         = 1000;
    burst_permille    = 0;
    accept_permille   = 1000;
    urgent_mode       = URGENT_EXACT;
    hammer_bank       = 0;
    hammer_left       = 0;
    inject_req        = 1'b0;
    inject_now        = 1'b0;
    inject_rank       = 0;
    inject_bank       = 0;
    inject_row        = 0;
    ready_set         = READY_COOP;
    ready_new         = 1'b0;
    drive_en          = 1'b0;
    drive_valid       = '0;
    drive_rank        = '0;
    drive_bank        = '0;
    drive_row         = '0;
    drive_injected    = 1'b0;
    drive_en_set      = 1'b0;
    drive_valid_set   = '0;
    drive_rank_set    = '0;
    drive_bank_set    = '0;
    drive_row_set     = '0;
    drive_injected_set = 1'b0;
    inj_rank_q        = 0;
    inj_bank_q        = 0;
    inj_row_q         = 0;
    hold_arm          = 0;
    hold_len          = 0;
    hold_left         = 0;
    hold_arm_set      = 0;
    hold_len_set      = 0;
    hold_new          = 1'b0;
    hold_stop         = 1'b0;
    hot_on            = 1'b0;
    withhold_left     = 0;
    accept_q          = 1'b1;
    urgent_count      = 0;
    urgent_target     = URGENT_MAX;
    pending_banks     = '0;
    pend_extra        = '0;
    n_act             = 0;
    n_act_hit         = 0;
    n_attempt         = 0;
    n_attempt_blocked = 0;
    n_attempt_refresh = 0;
    n_urgent_accept   = 0;
    n_accept          = 0;
    max_urgent_wait   = 0;
    for (int b = 0; b < FLAT_BANKS; b++) begin
      queue[b]    = 0;
      head_hit[b] = 1'b0;
      last_act[b] = -1000;
      hot_valid[b] = 1'b0;
      hot_row[b]  = '0;
    end
    for (int l = 0; l < LANES; l++) begin
      cand_valid[l] = 1'b0;
      cand_bank[l]  = 0;
      cand_row[l]   = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle step
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // Step temporaries
  // ---------------------------------------------------------------------------
  bit                    hs;
  int                    uc;
  int                    order      [RANKS];
  int                    lane;
  int                    first_lane;
  int                    next;
  logic [FLAT_BANKS-1:0] pend;
  int                    t_bank;
  int                    t_rank;
  int                    t_start;
  int                    t_last;
  int                    t_lane;
  int                    t_swap;
  int                    t_pick;

  always @(posedge clk) begin : step

    // Requests of the tests
    if (ready_new) begin
      ready_mode <= ready_set;
      ready_new = 1'b0;
    end
    drive_en       <= drive_en_set;
    drive_valid    <= drive_valid_set;
    drive_rank     <= drive_rank_set;
    drive_bank     <= drive_bank_set;
    drive_row      <= drive_row_set;
    drive_injected <= drive_injected_set;

    // Ready hold: the count reads zero while held, as if forced
    uc = holding ? 0 : urgent_count;
    if (hold_fire && (hold_left == 0)) begin
      hold_arm  <= 0;
      hold_left <= (hold_len < 0) ? -1 : hold_len - 1;
    end else if (hold_left > 0) hold_left <= hold_left - 1;
    if (hold_stop) begin
      hold_left <= 0;
      hold_stop = 1'b0;
    end
    if (hold_new) begin
      hold_arm <= hold_arm_set;
      hold_len <= hold_len_set;
      hold_new = 1'b0;
    end

    hs = req_valid && req_ready;
    if (debug && (cycle % 2000 == 0)) begin
      $display("sched %0d: blocked %032h queues %0d cand %0d/%0d %0d/%0d", cycle, blocked,
               queue.sum(), cand_valid[0], cand_bank[0], cand_valid[1], cand_bank[1]);
    end

    // Lane results
    for (int l = 0; l < LANES; l++) begin
      if (act_valid[l] && !(inject_now && l == 0)) begin
        t_bank = cand_bank[l];
        n_act  = n_act + 1;
        if (head_hit[t_bank]) n_act_hit = n_act_hit + 1;
        head_hit[t_bank] = 1'b0;
        if (queue[t_bank] > 0) queue[t_bank] = queue[t_bank] - 1;
        if ((traffic == TRAFFIC_HAMMER) && (t_bank == hammer_bank) && (hammer_left > 0)) begin
          hammer_left <= hammer_left - 1;
        end
      end
      if (cand_valid[l] && !(inject_now && l == 0)) begin
        n_attempt = n_attempt + 1;
        if (blocked[cand_bank[l]]) begin
          n_attempt_blocked = n_attempt_blocked + 1;
          if (crn_tb.u_chk.refresh_cause(cand_bank[l])) begin
            n_attempt_refresh = n_attempt_refresh + 1;
            head_hit[cand_bank[l]] = 1'b1;
          end
        end
      end
      if (act_valid[l]) begin
        last_act[int'(act_rank[l])*BANKS+int'(act_bank[l])] <= cycle;
      end
    end
    inject_now <= inject_req;
    if (inject_req) begin
      inject_req <= 1'b0;
      inj_rank_q <= inject_rank;
      inj_bank_q <= inject_bank;
      inj_row_q  <= inject_row;
    end

    // Urgent bound, from the scheduler's side
    if (hs) begin
      n_accept <= n_accept + 1;
      if (req_urgent) begin
        n_urgent_accept <= n_urgent_accept + 1;
        if (uc + 1 > max_urgent_wait) max_urgent_wait <= uc + 1;
      end
      urgent_count  <= 0;
      urgent_target <= pick_target();
    end else if (req_valid && req_urgent) begin
      urgent_count <= uc + 1;
      if (uc + 1 >= URGENT_MAX) begin
        crn_tb.fail($sformatf(
                    "scheduler model: urgent %s not accepted in %0d cycles",
                    cmd_name(
                        int'(req_cmd)
                    ),
                    URGENT_MAX
                    ));
      end
    end else urgent_count <= 0;
    if (holding) urgent_count <= 0;

    // Withholding bursts
    if (withhold_left > 0) withhold_left <= withhold_left - 1;
    else if (rand_below(1000) < burst_permille) withhold_left <= 1 + rand_below(burst_max);
    accept_q <= rand_below(1000) < accept_permille;

    // Arrivals
    for (int b = 0; b < FLAT_BANKS; b++) begin
      if (!rank_mask[b>>$clog2(BANKS)] || (traffic == TRAFFIC_IDLE)) queue[b] = 0;
      else if (traffic == TRAFFIC_SATURATED) queue[b] = 1000;
    end
    if ((traffic == TRAFFIC_RANDOM || traffic == TRAFFIC_HAMMER) && (rank_mask != 0)) begin
      for (int k = 0; k < LANES; k++) begin
        if (rand_below(1000) < arrival_permille) begin
          t_rank = rand_below(RANKS);
          while (!rank_mask[t_rank]) t_rank = (t_rank + 1) & (RANKS - 1);
          t_bank = t_rank * BANKS + rand_below(BANKS);
          if (queue[t_bank] < 64) queue[t_bank] = queue[t_bank] + 1;
        end
      end
    end
    // The hammered bank's queue follows hammer_left alone, so other demand on
    // that bank is dropped: traffic without a hammer is TRAFFIC_RANDOM
    if (traffic == TRAFFIC_HAMMER) begin
      queue[hammer_bank] = (hammer_left > 0) ? 1 : 0;
    end
    for (int b = 0; b < FLAT_BANKS; b++) pend[b] = (queue[b] > 0) || pend_extra[b];
    pending_banks <= pend;

    // Candidates for the next cycle
    for (int k = 0; k < RANKS; k++) order[k] = k;
    for (int k = RANKS - 1; k > 0; k--) begin
      t_pick = rand_below(k + 1);
      t_swap = order[k];
      order[k] = order[t_pick];
      order[t_pick] = t_swap;
    end
    first_lane = rand_below(LANES);
    lane = 0;
    next = cycle + 1;
    for (int l = 0; l < LANES; l++) cand_valid[l] <= 1'b0;
    for (int k = 0; k < RANKS; k++) begin
      t_rank = order[k];
      if (rank_mask[t_rank] && (lane < LANES)) begin
        t_start = rand_below(BANKS);
        t_pick  = -1;
        for (int i = 0; i < BANKS; i++) begin
          t_bank = t_rank * BANKS + ((t_start + i) & (BANKS - 1));
          if ((t_pick < 0) && (queue[t_bank] > 0) && !in_intent(t_bank)) begin
            t_last = last_act[t_bank];
            if ((act_valid[0] && (cand_bank[0] == t_bank)) ||
                (act_valid[1] && (cand_bank[1] == t_bank)))
              t_last = cycle;
            if (next >= t_last + T_RC) t_pick = t_bank;
          end
        end
        if (t_pick >= 0) begin
          t_lane = (first_lane + lane) & (LANES - 1);
          cand_valid[t_lane] <= 1'b1;
          cand_bank[t_lane]  <= t_pick;
          cand_row[t_lane]   <= 18'(rand_below(1 << 18));
          lane = lane + 1;
        end
      end
    end
  end

endmodule
