module sid_rdc_service #(
    parameter int NUM_MARKED = 8,
    parameter int NUM_DIRECT = 4,
    parameter int DEPTH = 8,
    parameter int STAMP_W = 32,
    parameter int LAST_STEP = 30,
    localparam int NUM = NUM_MARKED + NUM_DIRECT,
    localparam int SRC_W = $clog2(NUM),
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int STEP_W = $clog2(LAST_STEP + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM-1:0] on_i,

    // marks from the excitation
    input logic [NUM_MARKED-1:0] mark_i,
    input logic [STAMP_W-1:0] mark_stamp_i[NUM_MARKED],
    input logic [NUM_MARKED-1:0] mark_positive_i,

    // decimations from the bank
    input logic [NUM_MARKED-1:0] valid_i,
    input logic [NUM_MARKED-1:0] settled_i,
    input logic [1:0] rail_i[NUM_MARKED],

    // entries that carry their own stamp, sources NUM_MARKED and up
    input logic [NUM_DIRECT-1:0] direct_valid_i,
    input logic [STAMP_W-1:0] direct_stamp_i[NUM_DIRECT],

    // job in the engine
    output logic job_start_o,
    output logic [SRC_W-1:0] job_start_src_o,
    output logic job_busy_o,
    output logic [STEP_W-1:0] job_step_o,
    output logic [SRC_W-1:0] job_src_o,
    output logic [STAMP_W-1:0] job_stamp_o,
    output logic job_positive_o,
    output logic [1:0] job_rail_o,
    output logic job_finish_o,

    // one pulse per served entry, the cycle after its job finishes
    output logic serve_valid_o,
    output logic serve_update_o,
    output logic [SRC_W-1:0] serve_src_o,

    output logic busy_o,
    output logic direct_busy_o
);

  // a source code past the last source reads as off
  localparam logic [SRC_W-1:0] LAST_SRC = SRC_W'(NUM - 1);

  typedef struct packed {
    logic [SRC_W-1:0] src;
    logic [STAMP_W-1:0] stamp;
    logic positive;
    logic settled;
    logic [1:0] rail;
  } entry_t;

  // stamp and peak sign of the latest mark
  logic [STAMP_W-1:0] stamp_q[NUM_MARKED];
  logic [NUM_MARKED-1:0] positive_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      positive_q <= '0;
      for (int r = 0; r < NUM_MARKED; r++) begin
        stamp_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_MARKED; r++) begin
        if (mark_i[r]) begin
          stamp_q[r] <= mark_stamp_i[r];
          positive_q[r] <= mark_positive_i[r];
        end
      end
    end
  end

  // job state
  logic busy_q;
  logic direct_job_q;
  logic [STEP_W-1:0] step_q;
  logic [SRC_W-1:0] src_q;
  logic [STAMP_W-1:0] job_stamp_q;
  logic job_positive_q;
  logic job_settled_q;
  logic [1:0] job_rail_q;
  logic kill_q;
  logic finish;
  logic start;

  entry_t queue_q[DEPTH];
  logic [COUNT_W-1:0] count_q;
  entry_t head;

  assign head = queue_q[0];
  // finish is registered, so that the queue does not wait for the step compare
  logic finish_q;

  assign finish = finish_q;
  assign start  = (count_q != '0) && ((head.src <= LAST_SRC) && on_i[head.src]) &&
      (!busy_q || finish);

  // A direct source has at most one entry waiting. Its flag saves the search of the queue on the
  // path to the count: a new entry replaces the waiting one, unless that one starts in this cycle.
  logic [NUM_DIRECT-1:0] waiting_q;
  logic [NUM_DIRECT-1:0] head_direct;
  logic [NUM_DIRECT-1:0] arrive;
  logic [NUM_DIRECT-1:0] replace;

  always_comb begin
    for (int o = 0; o < NUM_DIRECT; o++) begin
      head_direct[o] = head.src == SRC_W'(NUM_MARKED + o);
      arrive[o] = direct_valid_i[o] && on_i[NUM_MARKED+o];
      replace[o] = arrive[o] && waiting_q[o] && !(start && head_direct[o]);
    end
  end

  // arrivals, lower source first
  logic [  NUM-1:0] push;
  logic [COUNT_W:0] rank [NUM];

  always_comb begin
    push = {arrive & ~replace, valid_i & on_i[NUM_MARKED-1:0]};
    rank[0] = '0;
    for (int r = 1; r < NUM; r++) begin
      rank[r] = rank[r-1] + (COUNT_W + 1)'(push[r-1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      for (int o = 0; o < NUM_DIRECT; o++) begin
        if (!on_i[NUM_MARKED+o]) begin
          waiting_q[o] <= 1'b0;
        end else if (arrive[o]) begin
          waiting_q[o] <= 1'b1;
        end else if (start && head_direct[o]) begin
          waiting_q[o] <= 1'b0;
        end
      end
    end
  end

  // The queue closes up over the head that starts and over every entry whose source is off, then
  // takes the arrivals behind the entries it keeps.
  logic [DEPTH-1:0] keep;
  logic [COUNT_W:0] place[DEPTH];
  logic [COUNT_W:0] base;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      keep[s] = (COUNT_W'(s) < count_q) && ((queue_q[s].src <= LAST_SRC) && on_i[queue_q[s].src]) &&
          !((s == 0) && start);
    end
    place[0] = '0;
    for (int s = 1; s < DEPTH; s++) begin
      place[s] = place[s-1] + (COUNT_W + 1)'(keep[s-1]);
    end
    base = place[DEPTH-1] + (COUNT_W + 1)'(keep[DEPTH-1]);
  end


  // The slot of each entry as a one-hot position: a kept entry t goes to the number of kept entries
  // below it, and arrival r to that number over the whole queue plus its rank. The selects of the
  // wide entry multiplexers then wait on no adder or compare.
  logic [DEPTH:0] place_onehot[DEPTH+1];
  logic [NUM-1:0] rank_onehot[NUM];
  logic [DEPTH-1:0] take_kept[DEPTH];
  logic [NUM-1:0] take_push[DEPTH];
  entry_t arrival[NUM];
  entry_t kept[DEPTH];
  entry_t queue_d[DEPTH];

  always_comb begin
    place_onehot[0] = (DEPTH + 1)'(1);
    for (int t = 0; t < DEPTH; t++) begin
      place_onehot[t+1] = keep[t] ? place_onehot[t] << 1 : place_onehot[t];
    end
    rank_onehot[0] = NUM'(1);
    for (int r = 1; r < NUM; r++) begin
      rank_onehot[r] = push[r-1] ? rank_onehot[r-1] << 1 : rank_onehot[r-1];
    end

    for (int s = 0; s < DEPTH; s++) begin
      for (int t = 0; t < DEPTH; t++) begin
        take_kept[s][t] = keep[t] && place_onehot[t][s];
      end
      for (int r = 0; r < NUM; r++) begin
        take_push[s][r] = 1'b0;
        for (int b = 0; b <= s; b++) begin
          if (s - b < NUM) begin
            take_push[s][r] = take_push[s][r] || (place_onehot[DEPTH][b] && rank_onehot[r][s-b]);
          end
        end
        take_push[s][r] = take_push[s][r] && push[r];
      end
    end

    for (int r = 0; r < NUM_MARKED; r++) begin
      arrival[r] = '{
          src: SRC_W'(r),
          stamp: stamp_q[r],
          positive: positive_q[r],
          settled: settled_i[r],
          rail: rail_i[r]
      };
    end
    for (int o = 0; o < NUM_DIRECT; o++) begin
      arrival[NUM_MARKED+o] = '{
          src: SRC_W'(NUM_MARKED + o),
          stamp: direct_stamp_i[o],
          positive: 1'b1,
          settled: 1'b1,
          rail: 2'b00
      };
    end

    // a replacing entry takes the place of the waiting one
    for (int t = 0; t < DEPTH; t++) begin
      kept[t] = queue_q[t];
      for (int o = 0; o < NUM_DIRECT; o++) begin
        if (replace[o] && (queue_q[t].src == SRC_W'(NUM_MARKED + o))) begin
          kept[t] = arrival[NUM_MARKED+o];
        end
      end
    end

    // at most one select of a slot is high, so the slot is the OR of the selected entries
    for (int s = 0; s < DEPTH; s++) begin
      queue_d[s] = '0;
      for (int t = 0; t < DEPTH; t++) begin
        queue_d[s] = queue_d[s] | (kept[t] & {$bits(entry_t) {take_kept[s][t]}});
      end
      for (int r = 0; r < NUM; r++) begin
        queue_d[s] = queue_d[s] | (arrival[r] & {$bits(entry_t) {take_push[s][r]}});
      end
    end
  end

  logic [COUNT_W:0] count_d;

  always_comb begin
    count_d = base + rank[NUM-1] + (COUNT_W + 1)'(push[NUM-1]);
    if (count_d > (COUNT_W + 1)'(DEPTH)) begin
      count_d = (COUNT_W + 1)'(DEPTH);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      for (int s = 0; s < DEPTH; s++) begin
        queue_q[s] <= '0;
      end
    end else begin
      count_q <= COUNT_W'(count_d);
      for (int s = 0; s < DEPTH; s++) begin
        queue_q[s] <= queue_d[s];
      end
    end
  end

  // job control
  logic job_on;

  assign job_on = (src_q <= LAST_SRC) && on_i[src_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      direct_job_q <= 1'b0;
      step_q <= '0;
      src_q <= '0;
      job_stamp_q <= '0;
      job_positive_q <= 1'b0;
      job_settled_q <= 1'b0;
      job_rail_q <= '0;
      kill_q <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      if (start) begin
        finish_q <= !head.settled;
      end else if (finish_q) begin
        finish_q <= 1'b0;
      end else if (busy_q) begin
        finish_q <= step_q == STEP_W'(LAST_STEP - 1);
      end
      if (start) begin
        busy_q <= 1'b1;
        direct_job_q <= head.src >= SRC_W'(NUM_MARKED);
        step_q <= '0;
        src_q <= head.src;
        job_stamp_q <= head.stamp;
        job_positive_q <= head.positive;
        job_settled_q <= head.settled;
        job_rail_q <= head.rail;
        kill_q <= 1'b0;
      end else if (finish) begin
        busy_q <= 1'b0;
        step_q <= '0;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (!job_on) begin
          kill_q <= 1'b1;
        end
      end
    end
  end

  // served entries
  logic serve_valid_q;
  logic serve_update_q;
  logic [SRC_W-1:0] serve_src_q;
  logic serve_direct_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      serve_valid_q <= 1'b0;
      serve_update_q <= 1'b0;
      serve_src_q <= '0;
      serve_direct_q <= 1'b0;
    end else begin
      serve_valid_q  <= finish && !kill_q && job_on;
      serve_update_q <= finish && !kill_q && job_on && job_settled_q;
      if (finish) begin
        serve_src_q <= src_q;
        serve_direct_q <= direct_job_q;
      end
    end
  end

  assign job_start_o = start;
  assign job_start_src_o = head.src;
  assign job_busy_o = busy_q;
  assign job_step_o = step_q;
  assign job_src_o = src_q;
  assign job_stamp_o = job_stamp_q;
  assign job_positive_o = job_positive_q;
  assign job_rail_o = job_rail_q;
  assign job_finish_o = finish && !kill_q && job_on;
  assign serve_valid_o = serve_valid_q;
  assign serve_update_o = serve_update_q;
  assign serve_src_o = serve_src_q;
  assign busy_o = busy_q || (count_q != '0) || serve_valid_q;

  // Direct entries waiting, in a job or in their serve cycle. The job's kind is kept in a register
  // of its own, because src_q drives the stamp difference, the slowest path of the unit.
  assign direct_busy_o = (waiting_q != '0) || (busy_q && direct_job_q) ||
      (serve_valid_q && serve_direct_q);

endmodule
