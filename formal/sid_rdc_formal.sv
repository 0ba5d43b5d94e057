module sid_rdc_formal (
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] on,
    input logic [3:0] mark,
    input logic [1:0] mark_stamp[4],
    input logic [3:0] mark_positive,
    input logic [3:0] valid,
    input logic [3:0] settled,
    input logic [1:0] rail[4]
);

  // a small service: four resolvers, a queue of two, jobs of four steps
  localparam int NUM = 4;
  localparam int DEPTH = 2;
  localparam int STAMP_W = 2;
  localparam int LAST_STEP = 3;
  localparam int RES_IDX_W = 2;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int STEP_W = $clog2(LAST_STEP + 1);
  localparam int JOB = LAST_STEP + 1;
  localparam int BOUND = DEPTH * JOB + LAST_STEP + 2;
  localparam int AGE_W = 5;

  logic job_busy;
  logic [STEP_W-1:0] job_step;
  logic [RES_IDX_W-1:0] job_res;
  logic [STAMP_W-1:0] job_stamp;
  logic job_positive;
  logic [1:0] job_rail;
  logic job_finish;
  logic serve_valid;
  logic serve_update;
  logic [RES_IDX_W-1:0] serve_res;
  logic busy;

  sid_rdc_service #(
      .NUM(NUM),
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
      .job_busy_o(job_busy),
      .job_step_o(job_step),
      .job_res_o(job_res),
      .job_stamp_o(job_stamp),
      .job_positive_o(job_positive),
      .job_rail_o(job_rail),
      .job_finish_o(job_finish),
      .serve_valid_o(serve_valid),
      .serve_update_o(serve_update),
      .serve_res_o(serve_res),
      .busy_o(busy)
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

  // reference: latest mark, outstanding sample and its age per resolver
  logic [NUM-1:0] push;
  logic [NUM-1:0] served;
  logic [NUM-1:0][STAMP_W-1:0] mark_stamp_q;
  logic [NUM-1:0] mark_positive_q;
  logic [NUM-1:0] outstanding_q;
  logic [NUM-1:0][AGE_W-1:0] age_q;
  logic [NUM-1:0][STAMP_W-1:0] stamp_q;
  logic [NUM-1:0] positive_q;
  logic [NUM-1:0] settled_q;

  always_comb begin
    push = valid & on;
    served = '0;
    served[serve_res] = serve_valid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      mark_positive_q <= '0;
      positive_q <= '0;
      settled_q <= '0;
      for (int r = 0; r < NUM; r++) begin
        mark_stamp_q[r] <= '0;
        age_q[r] <= '0;
        stamp_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM; r++) begin
        if (mark[r]) begin
          mark_stamp_q[r] <= mark_stamp[r];
          mark_positive_q[r] <= mark_positive[r];
        end
        if (push[r]) begin
          outstanding_q[r] <= 1'b1;
          age_q[r] <= AGE_W'(1);
          stamp_q[r] <= mark_stamp_q[r];
          positive_q[r] <= mark_positive_q[r];
          settled_q[r] <= settled[r];
        end else if (served[r] || !on[r]) begin
          outstanding_q[r] <= 1'b0;
          age_q[r] <= '0;
        end else if (outstanding_q[r] && (age_q[r] != '1)) begin
          age_q[r] <= age_q[r] + 1'b1;
        end
      end
    end
  end

  // one sample per resolver in flight, at most DEPTH resolvers on
  always_comb begin
    for (int r = 0; r < NUM; r++) begin
      assume (!push[r] || !outstanding_q[r]);
    end
    assume ((3'(on[0]) + 3'(on[1]) + 3'(on[2]) + 3'(on[3])) <= 3'(DEPTH));
  end

  // latest mark as the service holds it
  logic [NUM-1:0][STAMP_W-1:0] held_stamp;

  always_comb begin
    for (int r = 0; r < NUM; r++) begin
      held_stamp[r] = u_service.stamp_q[r];
    end
  end

  assert property (@(posedge clk_i)
      !checking || ((held_stamp == mark_stamp_q) && (u_service.positive_q == mark_positive_q)));

  // queue entries as packed copies
  logic [DEPTH-1:0][RES_IDX_W-1:0] entry_res;
  logic [DEPTH-1:0][STAMP_W-1:0] entry_stamp;
  logic [DEPTH-1:0] entry_positive;
  logic [DEPTH-1:0] entry_settled;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      entry_res[s] = u_service.queue_q[s].res;
      entry_stamp[s] = u_service.queue_q[s].stamp;
      entry_positive[s] = u_service.queue_q[s].positive;
      entry_settled[s] = u_service.queue_q[s].settled;
    end
  end

  // where each outstanding sample is held
  logic [NUM-1:0] in_engine;
  logic [NUM-1:0] in_serve;
  logic [NUM-1:0][1:0] in_queue;
  logic [NUM-1:0][COUNT_W:0] position;
  logic [AGE_W+2:0] remaining;

  always_comb begin
    remaining = '0;
    if (job_busy && u_service.job_settled_q) begin
      remaining = (AGE_W + 3)'(LAST_STEP) - (AGE_W + 3)'(job_step);
    end
    for (int r = 0; r < NUM; r++) begin
      in_engine[r] = job_busy && !u_service.kill_q && (job_res == RES_IDX_W'(r));
      in_serve[r]  = serve_valid && (serve_res == RES_IDX_W'(r));
      in_queue[r]  = '0;
      position[r]  = '0;
      for (int s = 0; s < DEPTH; s++) begin
        if ((COUNT_W'(s) < u_service.count_q) && (entry_res[s] == RES_IDX_W'(r))) begin
          in_queue[r] = in_queue[r] + 1'b1;
          position[r] = (COUNT_W + 1)'(s);
        end
      end
    end
  end

  for (genvar r = 0; r < NUM; r++) begin : g_res
    // served only when outstanding, and held in exactly one place until then
    assert property (@(posedge clk_i) !checking || !served[r] || outstanding_q[r]);
    assert property (@(posedge clk_i)
        !checking || ((2'(in_engine[r]) + 2'(in_serve[r]) + in_queue[r]) == 2'(outstanding_q[r])));

    // served within the bound
    assert property (@(posedge clk_i)
        !checking || !outstanding_q[r] || (age_q[r] <= AGE_W'(BOUND)));

    // remaining wait of a held sample, which makes the bound inductive
    assert property (@(posedge clk_i)
        !checking || (in_queue[r] == '0) ||
        ((AGE_W + 3)'(age_q[r]) + remaining + (AGE_W + 3)'(position[r]) * (AGE_W + 3)'(JOB) +
         (AGE_W + 3)'(LAST_STEP + 2) <= (AGE_W + 3)'(BOUND)));
    assert property (@(posedge clk_i)
        !checking || !in_engine[r] ||
        ((AGE_W + 3)'(age_q[r]) + remaining + (AGE_W + 3)'(1) <= (AGE_W + 3)'(BOUND)));

    // the job carries the stamp, sign and settled flag of its own sample
    assert property (@(posedge clk_i)
        !checking || !in_engine[r] ||
        ((job_stamp == stamp_q[r]) && (job_positive == positive_q[r]) &&
         (u_service.job_settled_q == settled_q[r])));
    assert property (@(posedge clk_i) !checking || !in_serve[r] || (serve_update == settled_q[r]));
  end

  // queue entries carry their sample and keep arrival order, lower resolver first in a cycle
  for (genvar s = 0; s < DEPTH; s++) begin : g_entry
    assert property (@(posedge clk_i)
        !checking || (COUNT_W'(s) >= u_service.count_q) ||
        ((entry_stamp[s] == stamp_q[entry_res[s]]) &&
         (entry_positive[s] == positive_q[entry_res[s]]) &&
         (entry_settled[s] == settled_q[entry_res[s]])));
    if (s + 1 < DEPTH) begin : g_order
      assert property (@(posedge clk_i)
          !checking || (COUNT_W'(s + 1) >= u_service.count_q) ||
          (age_q[entry_res[s]] > age_q[entry_res[s+1]]) ||
          ((age_q[entry_res[s]] == age_q[entry_res[s+1]]) &&
           (entry_res[s] < entry_res[s+1])));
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

  assert property (@(posedge clk_i) !checking || (u_service.count_q <= COUNT_W'(DEPTH)));
  assert property (@(posedge clk_i) !checking || !job_busy || (job_step <= STEP_W'(LAST_STEP)));
  assert property (@(posedge clk_i) !checking || ((u_service.count_q == '0) && !job_busy) || busy);

endmodule
