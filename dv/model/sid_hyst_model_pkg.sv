package sid_hyst_model_pkg;
  import sid_pkg::*;

  localparam longint CLARKE_THIRD = 21845;
  localparam longint CLARKE_INV_SQRT3 = 37837;
  localparam longint ROUND_HALF = 32768;

  // inputs of one axis clock cycle
  typedef struct {
    bit comp_valid;
    int value[NUM_LEGS];
    bit vref_valid;
    sid_law_e vref_law;
    int ref_alpha;
    int ref_beta;
    bit sample_event;
    bit hyst_active;
    bit override;
    sid_word_t mode;
    sid_word_t band;
    sid_word_t dwell;
    sid_word_t rate;
  } sid_hyst_in_t;

  typedef struct {
    longint start;
    int i_alpha;
    int i_beta;
    longint e_alpha;
    longint e_beta;
    bit armed_at_error;
  } sid_hyst_eval_t;

  function automatic bit is_hyst(input sid_law_e law);
    return law == LAW_HYST_VAR || law == LAW_HYST_LIM;
  endfunction

  // Clarke on constants, comparator counts
  function automatic int clarke_alpha(input int va, input int vb, input int vc);
    longint sum;
    sum = 2 * longint'(va) - longint'(vb) - longint'(vc);
    return int'((CLARKE_THIRD * sum + ROUND_HALF) >>> 16);
  endfunction

  function automatic int clarke_beta(input int vb, input int vc);
    longint sum;
    sum = longint'(vb) - longint'(vc);
    return int'((CLARKE_INV_SQRT3 * sum + ROUND_HALF) >>> 16);
  endfunction

  // three-level comparator
  function automatic int next_level(input longint error, input longint half_band,
                                    input int previous);
    if (error > half_band) return 1;
    if (error < -half_band) return -1;
    if (previous == 1 && error > 0) return 1;
    if (previous == -1 && error < 0) return -1;
    return 0;
  endfunction

  // |delta i_b| < |delta i_c|
  function automatic bit select_bit(input longint e_alpha, input longint e_beta);
    return e_alpha != 0 && e_beta != 0 && ((e_alpha > 0) == (e_beta > 0));
  endfunction

  // switching table, bit k for phase k; returns 3'bxxx for the zero vector
  function automatic logic [2:0] table_state(input int level_alpha, input int level_beta,
                                             input bit select);
    // state written as {Sc, Sb, Sa}
    if (level_alpha == 1 && level_beta == 1) return 3'b011;
    if (level_alpha == 1 && level_beta == 0) return 3'b001;
    if (level_alpha == 1 && level_beta == -1) return 3'b101;
    if (level_alpha == 0 && level_beta == 1) return select ? 3'b011 : 3'b010;
    if (level_alpha == 0 && level_beta == -1) return select ? 3'b100 : 3'b101;
    if (level_alpha == -1 && level_beta == 1) return 3'b010;
    if (level_alpha == -1 && level_beta == 0) return 3'b110;
    if (level_alpha == -1 && level_beta == -1) return 3'b100;
    return 3'bxxx;
  endfunction

  function automatic logic [2:0] resolve_zero(input logic [2:0] present);
    int high;
    high = int'(present[0]) + int'(present[1]) + int'(present[2]);
    return high >= 2 ? 3'b111 : 3'b000;
  endfunction

  function automatic logic [2:0] target_state(input int level_alpha, input int level_beta,
                                              input bit select, input logic [2:0] present);
    if (level_alpha == 0 && level_beta == 0) return resolve_zero(present);
    return table_state(level_alpha, level_beta, select);
  endfunction

  function automatic int level_code(input int level);
    return level == 1 ? 1 : level == -1 ? 3 : 0;
  endfunction

  function automatic int saturate16(input longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // table row index 0 to 10 in the order of the specification
  function automatic int row_index(input int level_alpha, input int level_beta, input bit select);
    if (level_alpha == 1) return 1 - level_beta;
    if (level_alpha == -1) return 9 - level_beta;
    if (level_beta == 1) return select ? 3 : 4;
    if (level_beta == -1) return select ? 6 : 7;
    return 5;
  endfunction

  localparam int ROWS = 11;

  // behavioural model of one axis, stepped once per axis clock cycle
  class sid_hyst_model;
    int axis;

    // architectural state
    longint now;
    bit armed;
    logic [2:0] state;
    int level_alpha;
    int level_beta;
    bit select;
    bit candidate;
    bit candidate_first;
    bit changed;
    longint last_change;
    int tokens;
    int refill;
    bit limited;
    int ref_alpha;
    int ref_beta;
    sid_hyst_eval_t pipe[$];

    // status
    int status_i_alpha;
    int status_i_beta;
    longint status_e_alpha;
    longint status_e_beta;
    int changes;
    int held;

    // what the last step did
    bit last_changed;
    bit last_held;
    bit last_disarm;
    bit last_arm;
    bit last_evaluated;
    bit last_dropped;
    longint last_change_at;

    // coverage
    int cov_row[ROWS];
    int cov_row_applied[ROWS];
    int cov_zero_high;
    int cov_zero_low;
    int cov_select[9];
    int cov_edge[16];
    int cov_dwell_block_last;
    int cov_dwell_exact;
    int cov_token_block;
    int cov_refill_spend;
    int cov_arm_disarm;
    int cov_change_disarm;
    int cov_ref_late;
    int cov_ref_just;
    int cov_event_new_candidate;
    int cov_dropped;
    int cov_replaced;
    int cov_lim_event_change;
    int cov_lim_event_closed;
    int cov_burst_cut;
    int cov_override_disarm;
    int cov_law_disarm;
    int cov_law_kept;
    longint last_ref_write;

    function new(input int axis_number);
      axis = axis_number;
      reset(1);
      clear_coverage();
    endfunction

    function void clear_coverage();
      foreach (cov_row[i]) begin
        cov_row[i] = 0;
        cov_row_applied[i] = 0;
      end
      foreach (cov_select[i]) cov_select[i] = 0;
      foreach (cov_edge[i]) cov_edge[i] = 0;
      cov_zero_high = 0;
      cov_zero_low = 0;
      cov_dwell_block_last = 0;
      cov_dwell_exact = 0;
      cov_token_block = 0;
      cov_refill_spend = 0;
      cov_arm_disarm = 0;
      cov_change_disarm = 0;
      cov_ref_late = 0;
      cov_ref_just = 0;
      cov_event_new_candidate = 0;
      cov_dropped = 0;
      cov_replaced = 0;
      cov_lim_event_change = 0;
      cov_lim_event_closed = 0;
      cov_burst_cut = 0;
      cov_override_disarm = 0;
      cov_law_disarm = 0;
      cov_law_kept = 0;
    endfunction

    // core reset; the bucket fills to the capacity of the active set
    function void reset(input int capacity);
      now = 0;
      armed = 1'b0;
      state = 3'b000;
      level_alpha = 0;
      level_beta = 0;
      select = 1'b0;
      candidate = 1'b0;
      candidate_first = 1'b0;
      changed = 1'b0;
      last_change = 0;
      tokens = capacity;
      refill = 0;
      limited = 1'b0;
      ref_alpha = 0;
      ref_beta = 0;
      pipe.delete();
      status_i_alpha = 0;
      status_i_beta = 0;
      status_e_alpha = 0;
      status_e_beta = 0;
      changes = 0;
      held = 0;
      last_changed = 1'b0;
      last_held = 1'b0;
      last_disarm = 1'b0;
      last_arm = 1'b0;
      last_evaluated = 1'b0;
      last_dropped = 1'b0;
      last_change_at = -1;
      last_ref_write = -100;
    endfunction

    static function int capacity_of(input sid_word_t rate);
      return rate[23:16] == 0 ? 1 : int'(rate[23:16]);
    endfunction

    // form in use in a cycle with this mode word
    function bit form_limited(input sid_word_t mode);
      sid_law_e law;
      law = sid_law_e'(mode[1:0]);
      if (is_hyst(law)) return law == LAW_HYST_LIM;
      return limited;
    endfunction

    function logic [2:0] target();
      return target_state(level_alpha, level_beta, select, state);
    endfunction

    // a change is waiting for the limits or for an event
    function bit pending();
      return armed && candidate && target() != state;
    endfunction

    function bit in_flight();
      return pipe.size() != 0;
    endfunction

    function int tokens_seen(input sid_word_t rate);
      return armed ? tokens : capacity_of(rate);
    endfunction

    // status words 56 to 61 as the specification lays them out
    function sid_word_t status_word(input int word, input sid_word_t mode, input sid_word_t rate);
      sid_word_t value;
      value = '0;
      case (word)
        0: begin
          value[2:0] = state;
          value[3] = armed;
          value[4] = form_limited(mode);
          value[5] = candidate;
          value[9:8] = 2'(level_code(level_alpha));
          value[11:10] = 2'(level_code(level_beta));
          value[12] = select;
          value[23:16] = 8'(tokens_seen(rate));
        end
        1: value = {16'(status_i_beta), 16'(status_i_alpha)};
        2: value = 32'(ref_alpha);
        3: value = 32'(ref_beta);
        4: value = {16'(saturate16(status_e_beta)), 16'(saturate16(status_e_alpha))};
        5: value = {16'(held), 16'(changes)};
        default: value = '0;
      endcase
      return value;
    endfunction

    // one cycle of the axis clock with the inputs of that cycle
    function void step(input sid_hyst_in_t in);
      sid_law_e law;
      bit form;
      longint half_alpha;
      longint half_beta;
      int capacity;
      int period;
      int dwell;
      bit disarm;
      bit arm;
      bit complete;
      sid_hyst_eval_t finishing;
      logic [2:0] goal;
      bit dwell_ok;
      bit token_ok;
      bit form_ok;
      bit change;
      bit decision;
      bit added;
      int next_alpha;
      int next_beta;
      bit next_select;

      law = sid_law_e'(in.mode[1:0]);
      form = form_limited(in.mode);
      half_alpha = form ? 0 : longint'(in.band[15:0]);
      half_beta = form ? 0 : longint'(in.band[31:16]);
      capacity = capacity_of(in.rate);
      period = int'(in.rate[15:0]);
      dwell = int'(in.dwell[15:0]);

      disarm = in.override || (!is_hyst(law) && !in.hyst_active);
      arm = in.vref_valid && is_hyst(in.vref_law);
      last_disarm = disarm && armed;
      last_arm = arm && !armed && !disarm;
      if (arm && disarm && !armed) cov_arm_disarm++;
      if (disarm && armed && in.override) cov_override_disarm++;
      if (disarm && armed && !in.override) cov_law_disarm++;
      if (armed && !disarm && !is_hyst(law)) cov_law_kept++;

      // pipeline: read at t, errors at t + 3, levels registered at the end of t + 4
      if (in.comp_valid) begin
        sid_hyst_eval_t entry;
        entry.start = now;
        entry.i_alpha = clarke_alpha(in.value[0], in.value[1], in.value[2]);
        entry.i_beta = clarke_beta(in.value[1], in.value[2]);
        entry.e_alpha = 0;
        entry.e_beta = 0;
        entry.armed_at_error = 1'b0;
        pipe.push_back(entry);
        status_i_alpha = entry.i_alpha;
        status_i_beta = entry.i_beta;
      end
      complete = 1'b0;
      foreach (pipe[i]) begin
        if (pipe[i].start + 3 == now) begin
          pipe[i].e_alpha = longint'(ref_alpha) - longint'(pipe[i].i_alpha);
          pipe[i].e_beta = longint'(ref_beta) - longint'(pipe[i].i_beta);
          pipe[i].armed_at_error = armed;
          status_e_alpha = pipe[i].e_alpha;
          status_e_beta = pipe[i].e_beta;
          if (last_ref_write == now - 1) cov_ref_just++;
        end
        if (pipe[i].start + 4 == now) begin
          complete = 1'b1;
          finishing = pipe[i];
          if (last_ref_write == now - 1) cov_ref_late++;
        end
      end
      while (pipe.size() != 0 && pipe[0].start + 4 <= now) void'(pipe.pop_front());

      // decision of this cycle on the candidate visible now
      goal = target();
      dwell_ok = !changed || now - last_change >= longint'(dwell);
      token_ok = period == 0 || tokens >= 1;
      form_ok = !form || in.sample_event;
      change = armed && !disarm && candidate && goal != state && form_ok && dwell_ok && token_ok;
      decision = form ? in.sample_event : candidate_first;
      last_held = armed && !disarm && candidate && goal != state && decision
          && (!dwell_ok || !token_ok);
      if (last_held) begin
        held = (held + 1) & 16'hffff;
        if (!dwell_ok && now - last_change == longint'(dwell) - 1) cov_dwell_block_last++;
        if (!token_ok) cov_token_block++;
      end
      if (armed && disarm && candidate && goal != state && form_ok && dwell_ok && token_ok) begin
        cov_change_disarm++;
      end
      if (form && in.sample_event && armed && candidate && !disarm) begin
        if (change) cov_lim_event_change++;
        else if (goal != state) cov_lim_event_closed++;
      end
      if (form && in.sample_event && complete) cov_event_new_candidate++;

      // bucket and refill counter
      if (armed && !disarm) begin
        int next_tokens;
        if (period == 0) begin
          added = 1'b1;
          refill = 0;
          next_tokens = capacity;
        end else begin
          added = refill >= period - 1;
          refill = added ? 0 : refill + 1;
          next_tokens = tokens - int'(change) + int'(added);
          if (change && added) cov_refill_spend++;
          if (next_tokens > capacity) begin
            if (tokens > capacity) cov_burst_cut++;
            next_tokens = capacity;
          end
        end
        tokens = next_tokens;
      end else begin
        tokens = capacity;
        refill = 0;
      end

      // switching state
      last_changed = 1'b0;
      if (disarm) begin
        state = 3'b000;
        changed = 1'b0;
      end else if (change) begin
        int row;
        row = row_index(level_alpha, level_beta, select);
        cov_row_applied[row]++;
        if (row == 5) begin
          if (goal == 3'b111) cov_zero_high++;
          else cov_zero_low++;
        end
        if (changed && now - last_change == longint'(dwell) && dwell > 1) cov_dwell_exact++;
        state = goal;
        changed = 1'b1;
        last_change = now;
        last_changed = 1'b1;
        last_change_at = now;
        changes = (changes + 1) & 16'hffff;
      end

      // levels and candidate
      last_evaluated = 1'b0;
      last_dropped = 1'b0;
      candidate_first = 1'b0;
      if (complete) begin
        next_alpha = next_level(finishing.e_alpha, half_alpha, level_alpha);
        next_beta = next_level(finishing.e_beta, half_beta, level_beta);
        next_select = select_bit(finishing.e_alpha, finishing.e_beta);
      end
      if (disarm) begin
        level_alpha = 0;
        level_beta = 0;
        select = 1'b0;
        candidate = 1'b0;
        if (complete) last_dropped = 1'b1;
      end else if (complete && finishing.armed_at_error && armed) begin
        int row;
        if (candidate && target() != state) cov_replaced++;
        // band edges reached: index by component, edge and previous level
        for (int component = 0; component < 2; component++) begin
          longint error;
          longint half;
          int previous;
          error = component == 0 ? finishing.e_alpha : finishing.e_beta;
          half = component == 0 ? half_alpha : half_beta;
          previous = component == 0 ? level_alpha : level_beta;
          if (error == half) cov_edge[8*component+(previous==1 ? 0 : previous==-1 ? 1 : 2)]++;
          if (error == half + 1) cov_edge[8*component+3]++;
          if (error == -half) cov_edge[8*component+(previous==-1 ? 4 : previous==1 ? 5 : 6)]++;
          if (error == -half - 1) cov_edge[8*component+7]++;
        end
        cov_select[3*(finishing.e_alpha > 0 ? 2 : finishing.e_alpha < 0 ? 0 : 1)
                   + (finishing.e_beta > 0 ? 2 : finishing.e_beta < 0 ? 0 : 1)]++;
        level_alpha = next_alpha;
        level_beta = next_beta;
        select = next_select;
        candidate = 1'b1;
        candidate_first = 1'b1;
        last_evaluated = 1'b1;
        row = row_index(level_alpha, level_beta, select);
        cov_row[row]++;
      end else if (complete) begin
        last_dropped = 1'b1;
        cov_dropped++;
      end

      // arming
      armed = !disarm && (armed || arm);

      // reference register and form
      if (in.vref_valid && is_hyst(in.vref_law)) begin
        ref_alpha = in.ref_alpha;
        ref_beta = in.ref_beta;
        last_ref_write = now;
      end
      if (is_hyst(law)) limited = law == LAW_HYST_LIM;
      now++;
    endfunction

  endclass

endpackage
