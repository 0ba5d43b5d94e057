module sid_rdc_formal (
    input logic clk_i,
    input logic rst_ni,
    input logic [7:0] on,
    input logic [3:0] mark,
    input logic [1:0] mark_stamp[4],
    input logic [3:0] mark_positive,
    input logic [3:0] valid,
    input logic [3:0] settled,
    input logic [1:0] rail[4],
    input logic [3:0] direct_valid,
    input logic [1:0] direct_stamp[4]
);

  // a small service: four marked and four direct sources, a queue of four, jobs of four steps
  localparam int NUM_MARKED = 4;
  localparam int NUM_DIRECT = 4;
  localparam int NUM = NUM_MARKED + NUM_DIRECT;
  localparam int DEPTH = 4;
  localparam int STAMP_W = 2;
  localparam int LAST_STEP = 3;
  localparam int SRC_W = 3;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int STEP_W = $clog2(LAST_STEP + 1);
  localparam int JOB = LAST_STEP + 1;
  localparam int BOUND = DEPTH * JOB + LAST_STEP + 2;
  localparam int AGE_W = 5;
  localparam int SUM_W = AGE_W + 3;

  logic job_start;
  logic [SRC_W-1:0] job_start_src;
  logic job_busy;
  logic [STEP_W-1:0] job_step;
  logic [SRC_W-1:0] job_src;
  logic [STAMP_W-1:0] job_stamp;
  logic job_positive;
  logic [1:0] job_rail;
  logic job_finish;
  logic serve_valid;
  logic serve_update;
  logic [SRC_W-1:0] serve_src;
  logic busy;
  logic direct_busy;

  sid_rdc_service #(
      .NUM_MARKED(NUM_MARKED),
      .NUM_DIRECT(NUM_DIRECT),
      .DEPTH(DEPTH),
      .STAMP_W(STAMP_W),
      .LAST_STEP(LAST_STEP)
  ) u_service (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .on_i(on),
      .mark_i(mark),
      .mark_stamp_i(mark_stamp),
      .mark_positive_i(mark_positive),
      .valid_i(valid),
      .settled_i(settled),
      .rail_i(rail),
      .direct_valid_i(direct_valid),
      .direct_stamp_i(direct_stamp),
      .job_start_o(job_start),
      .job_start_src_o(job_start_src),
      .job_busy_o(job_busy),
      .job_step_o(job_step),
      .job_src_o(job_src),
      .job_stamp_o(job_stamp),
      .job_positive_o(job_positive),
      .job_rail_o(job_rail),
      .job_finish_o(job_finish),
      .serve_valid_o(serve_valid),
      .serve_update_o(serve_update),
      .serve_src_o(serve_src),
      .busy_o(busy),
      .direct_busy_o(direct_busy)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;
  logic rst_q;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
    rst_q <= rst_ni;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_ni);
    end
  end

  logic checking;
  assign checking = initialized && rst_ni && rst_q;

  // Reference per source: the waiting entry with the age of its place in the queue (kept when a
  // new entry replaces it) and its stamp, sign and settled flag; then the entries whose jobs have
  // started and are not yet served, oldest first, at most two.
  logic [NUM-1:0] arrive;
  logic [NUM-1:0] started;
  logic [NUM-1:0] served;
  logic [NUM_MARKED-1:0][STAMP_W-1:0] mark_stamp_q;
  logic [NUM_MARKED-1:0] mark_positive_q;
  logic [NUM-1:0] waiting_q;
  logic [NUM-1:0][AGE_W-1:0] place_q;
  logic [NUM-1:0][STAMP_W-1:0] wait_stamp_q;
  logic [NUM-1:0] wait_positive_q;
  logic [NUM-1:0] wait_settled_q;
  logic [NUM-1:0][1:0] jobs_q;
  logic [NUM-1:0][1:0][AGE_W-1:0] job_age_q;
  logic [NUM-1:0][1:0][STAMP_W-1:0] job_stamp_q;
  logic [NUM-1:0][1:0] job_positive_q;
  logic [NUM-1:0][1:0] job_settled_q;

  // stamp, sign and settled flag of each source's arrival
  logic [NUM-1:0][STAMP_W-1:0] arrival_stamp;
  logic [NUM-1:0] arrival_positive;
  logic [NUM-1:0] arrival_settled;

  always_comb begin
    for (int r = 0; r < NUM_MARKED; r++) begin
      arrival_stamp[r] = mark_stamp_q[r];
      arrival_positive[r] = mark_positive_q[r];
      arrival_settled[r] = settled[r];
    end
    for (int o = 0; o < NUM_DIRECT; o++) begin
      arrival_stamp[NUM_MARKED+o] = direct_stamp[o];
      arrival_positive[NUM_MARKED+o] = 1'b1;
      arrival_settled[NUM_MARKED+o] = 1'b1;
    end
  end

  always_comb begin
    arrive = {direct_valid, valid} & on;
    started = '0;
    started[job_start_src] = job_start;
    served = '0;
    served[serve_src] = serve_valid;
  end

  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mark_positive_q <= '0;
      waiting_q <= '0;
      place_q <= '0;
      wait_stamp_q <= '0;
      wait_positive_q <= '0;
      wait_settled_q <= '0;
      jobs_q <= '0;
      job_age_q <= '0;
      job_stamp_q <= '0;
      job_positive_q <= '0;
      job_settled_q <= '0;
      for (int r = 0; r < NUM_MARKED; r++) begin
        mark_stamp_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_MARKED; r++) begin
        if (mark[r]) begin
          mark_stamp_q[r] <= mark_stamp[r];
          mark_positive_q[r] <= mark_positive[r];
        end
      end
      for (int r = 0; r < NUM; r++) begin
        // started entries: the served one leaves at the front, the starting one joins at the back
        logic [1:0] jobs;
        logic [1:0][AGE_W-1:0] ages;
        logic [1:0][STAMP_W-1:0] stamps;
        logic [1:0] signs;
        logic [1:0] flags;
        jobs   = jobs_q[r];
        stamps = job_stamp_q[r];
        signs  = job_positive_q[r];
        flags  = job_settled_q[r];
        for (int j = 0; j < 2; j++) begin
          ages[j] = older(job_age_q[r][j]);
        end
        if (served[r] && (jobs != '0)) begin
          ages[0] = ages[1];
          stamps[0] = stamps[1];
          signs[0] = signs[1];
          flags[0] = flags[1];
          jobs = jobs - 1'b1;
        end
        if (started[r] && (jobs != 2'd2)) begin
          ages[jobs[0]] = older(place_q[r]);
          stamps[jobs[0]] = wait_stamp_q[r];
          signs[jobs[0]] = wait_positive_q[r];
          flags[jobs[0]] = wait_settled_q[r];
          jobs = jobs + 1'b1;
        end
        job_age_q[r] <= ages;
        job_stamp_q[r] <= stamps;
        job_positive_q[r] <= signs;
        job_settled_q[r] <= flags;
        jobs_q[r] <= on[r] ? jobs : 2'd0;

        // waiting entry: a new place, or new data in the place it keeps
        if (!on[r]) begin
          waiting_q[r] <= 1'b0;
        end else if (arrive[r]) begin
          if (!waiting_q[r] || started[r]) begin
            place_q[r] <= '0;
          end else begin
            place_q[r] <= older(place_q[r]);
          end
          waiting_q[r] <= 1'b1;
          wait_stamp_q[r] <= arrival_stamp[r];
          wait_positive_q[r] <= arrival_positive[r];
          wait_settled_q[r] <= arrival_settled[r];
        end else if (started[r]) begin
          waiting_q[r] <= 1'b0;
        end else if (waiting_q[r]) begin
          place_q[r] <= older(place_q[r]);
        end
      end
    end
  end

  // A marked source has one sample in flight, since its marks are half a period apart. At most
  // DEPTH sources are on, so that every waiting entry has room.
  logic [3:0] on_count;

  always_comb begin
    on_count = '0;
    for (int r = 0; r < NUM; r++) begin
      on_count = on_count + 4'(on[r]);
    end
    for (int r = 0; r < NUM_MARKED; r++) begin
      assume (!arrive[r] || (!waiting_q[r] && (jobs_q[r] == '0)));
    end
    assume (on_count <= 4'(DEPTH));
  end

  // latest mark as the service holds it
  logic [NUM_MARKED-1:0][STAMP_W-1:0] held_stamp;

  always_comb begin
    for (int r = 0; r < NUM_MARKED; r++) begin
      held_stamp[r] = u_service.stamp_q[r];
    end
  end

  assert property (@(posedge clk_i)
      !checking || ((held_stamp == mark_stamp_q) && (u_service.positive_q == mark_positive_q)));

  // queue entries as packed copies
  logic [DEPTH-1:0][SRC_W-1:0] entry_src;
  logic [DEPTH-1:0][STAMP_W-1:0] entry_stamp;
  logic [DEPTH-1:0] entry_positive;
  logic [DEPTH-1:0] entry_settled;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      entry_src[s] = u_service.queue_q[s].src;
      entry_stamp[s] = u_service.queue_q[s].stamp;
      entry_positive[s] = u_service.queue_q[s].positive;
      entry_settled[s] = u_service.queue_q[s].settled;
    end
  end

  // where each entry is held
  logic [NUM-1:0] in_engine;
  logic [NUM-1:0] in_serve;
  logic [NUM-1:0][2:0] in_queue;
  logic [NUM-1:0][COUNT_W:0] position;
  logic [SUM_W-1:0] remaining;

  always_comb begin
    remaining = '0;
    if (job_busy && u_service.job_settled_q) begin
      remaining = SUM_W'(LAST_STEP) - SUM_W'(job_step);
    end
    for (int r = 0; r < NUM; r++) begin
      in_engine[r] = job_busy && !u_service.kill_q && (job_src == SRC_W'(r));
      in_serve[r]  = serve_valid && (serve_src == SRC_W'(r));
      in_queue[r]  = '0;
      position[r]  = '0;
      for (int s = 0; s < DEPTH; s++) begin
        if ((COUNT_W'(s) < u_service.count_q) && (entry_src[s] == SRC_W'(r))) begin
          in_queue[r] = in_queue[r] + 1'b1;
          position[r] = (COUNT_W + 1)'(s);
        end
      end
    end
  end

  for (genvar r = 0; r < NUM; r++) begin : g_src
    // served only after a start, started only from the queue, each held in exactly one place
    assert property (@(posedge clk_i) !checking || !served[r] || (jobs_q[r] != '0));
    assert property (@(posedge clk_i) !checking || !started[r] || waiting_q[r]);
    assert property (@(posedge clk_i) !checking || !started[r] || served[r] || (jobs_q[r] != 2'd2));
    assert property (@(posedge clk_i) !checking || (in_queue[r] == 3'(waiting_q[r])));
    assert property (@(posedge clk_i)
        !checking || (jobs_q[r] == (2'(in_engine[r]) + 2'(in_serve[r]))));

    // within the bound, from the place of the entry in the queue, so also from its own arrival
    assert property (@(posedge clk_i)
        !checking || (jobs_q[r] == '0) || (job_age_q[r][0] <= AGE_W'(BOUND)));
    assert property (@(posedge clk_i) !checking || !waiting_q[r] || (place_q[r] <= AGE_W'(BOUND)));

    // remaining wait of a held entry, which makes the bound inductive
    assert property (@(posedge clk_i)
        !checking || !waiting_q[r] ||
        (SUM_W'(place_q[r]) + remaining + SUM_W'(position[r]) * SUM_W'(JOB) +
         SUM_W'(LAST_STEP + 2) <= SUM_W'(BOUND)));
    assert property (@(posedge clk_i)
        !checking || !in_engine[r] ||
        (SUM_W'(job_age_q[r][jobs_q[r] - 1'b1]) + remaining + SUM_W'(1) <= SUM_W'(BOUND)));

    // the job carries the stamp, sign and settled flag of its own entry, and the serve pulse
    // belongs to the older started entry
    assert property (@(posedge clk_i)
        !checking || !in_engine[r] ||
        ((job_stamp == job_stamp_q[r][jobs_q[r]-1'b1]) &&
         (job_positive == job_positive_q[r][jobs_q[r]-1'b1]) &&
         (u_service.job_settled_q == job_settled_q[r][jobs_q[r]-1'b1])));
    assert property (@(posedge clk_i)
        !checking || !in_serve[r] || (serve_update == job_settled_q[r][0]));
    assert property (@(posedge clk_i)
        !checking || !in_serve[r] || !in_engine[r] || (jobs_q[r] == 2'd2));
  end

  // the flag of a waiting direct entry matches the queue, and a direct entry is always an update
  for (genvar o = 0; o < NUM_DIRECT; o++) begin : g_direct
    assert property (@(posedge clk_i)
        !checking || (u_service.waiting_q[o] == waiting_q[NUM_MARKED+o]));
    assert property (@(posedge clk_i)
        !checking || !waiting_q[NUM_MARKED+o] ||
        (wait_positive_q[NUM_MARKED+o] && wait_settled_q[NUM_MARKED+o]));
    assert property (@(posedge clk_i)
        !checking || (jobs_q[NUM_MARKED+o] == '0) ||
        (job_positive_q[NUM_MARKED+o][0] && job_settled_q[NUM_MARKED+o][0]));
    assert property (@(posedge clk_i)
        !checking || (jobs_q[NUM_MARKED+o] != 2'd2) ||
        (job_positive_q[NUM_MARKED+o][1] && job_settled_q[NUM_MARKED+o][1]));
  end

  // queue entries carry their entry and keep the order of their places, lower source first
  for (genvar s = 0; s < DEPTH; s++) begin : g_entry
    assert property (@(posedge clk_i)
        !checking || (COUNT_W'(s) >= u_service.count_q) ||
        ((entry_stamp[s] == wait_stamp_q[entry_src[s]]) &&
         (entry_positive[s] == wait_positive_q[entry_src[s]]) &&
         (entry_settled[s] == wait_settled_q[entry_src[s]])));
    if (s + 1 < DEPTH) begin : g_order
      assert property (@(posedge clk_i)
          !checking || (COUNT_W'(s + 1) >= u_service.count_q) ||
          (place_q[entry_src[s]] > place_q[entry_src[s+1]]) ||
          ((place_q[entry_src[s]] == place_q[entry_src[s+1]]) &&
           (entry_src[s] < entry_src[s+1])));
    end
  end

  // the slot multiplexers OR their inputs, so a slot takes at most one entry
  logic [DEPTH+NUM-1:0] slot_takes[DEPTH];

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      slot_takes[s] = {u_service.take_kept[s], u_service.take_push[s]};
    end
  end

  for (genvar s = 0; s < DEPTH; s++) begin : g_slot
    assert property (@(posedge clk_i)
        !checking || ((slot_takes[s] & (slot_takes[s] - 1'b1)) == '0));
  end

  // no entry is lost to a full queue
  logic [COUNT_W+3:0] queue_next;

  always_comb begin
    queue_next = (COUNT_W + 4)'(u_service.base);
    for (int r = 0; r < NUM; r++) begin
      queue_next = queue_next + (COUNT_W + 4)'(u_service.push[r]);
    end
  end

  assert property (@(posedge clk_i) !checking || (queue_next <= (COUNT_W + 4)'(DEPTH)));
  assert property (@(posedge clk_i) !checking || (u_service.count_q <= COUNT_W'(DEPTH)));
  assert property (@(posedge clk_i) !checking || !job_busy || (job_step <= STEP_W'(LAST_STEP)));
  assert property (@(posedge clk_i) !checking || ((u_service.count_q == '0) && !job_busy) || busy);

  // direct work in hand: a waiting or started entry, or a job of a direct source even if dropped
  logic direct_work;

  always_comb begin
    direct_work = job_busy && (job_src >= SRC_W'(NUM_MARKED));
    for (int o = 0; o < NUM_DIRECT; o++) begin
      direct_work = direct_work || waiting_q[NUM_MARKED+o] || (jobs_q[NUM_MARKED+o] != '0);
    end
  end

  assert property (@(posedge clk_i) !checking || (direct_busy == direct_work));

  // the kind registers of the job and of the serve cycle follow their sources
  assert property (@(posedge clk_i)
      !checking || (u_service.direct_job_q == (u_service.src_q >= SRC_W'(NUM_MARKED))));
  assert property (@(posedge clk_i)
      !checking || (u_service.serve_direct_q == (u_service.serve_src_q >= SRC_W'(NUM_MARKED))));

endmodule
