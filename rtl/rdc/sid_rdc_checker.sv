module sid_rdc_checker
  import sid_pkg::*;
#(
    parameter int DEPTH = 8,
    parameter int LAST_STEP = 30,
    parameter int COUNT_W = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_SRC-1:0] on,
    input logic [NUM_SRC-1:0] arrive,
    input logic [NUM_SRC-1:0] push,
    input logic start,
    input logic [RDC_SRC_W-1:0] start_src,
    input logic serve_valid,
    input logic [RDC_SRC_W-1:0] serve_src,
    input logic [RDC_SRC_W-1:0] job_src,
    input logic [RDC_SRC_W-1:0] scan_src,
    input logic update_valid,
    input logic update_obs,
    input logic [RES_W-1:0] update_res,
    input logic [COUNT_W-1:0] queue_count,
    input logic [COUNT_W:0] queue_kept,
    input logic job_busy,
    input logic res_busy,
    input logic res_work,
    input logic obs_entry,
    input logic [NUM_OBS-1:0] obs_valid,
    input logic parked,
    input logic park_stop,
    input logic exc,
    input logic exc_en
);

  // an entry waits behind at most DEPTH - 1 entries and one job, each of LAST_STEP + 1 cycles
  localparam int SERVICE_LIMIT = DEPTH * (LAST_STEP + 1) + LAST_STEP + 2;
  localparam int AGE_W = $clog2(SERVICE_LIMIT + 1);
  localparam int JOBS = 2;

  // Reference per source: the entry waiting in the queue, and the entries whose jobs have started
  // and are not yet served, oldest first. A job can start in the last cycle of the one before it,
  // whose serve pulse follows a cycle later, so two started entries of a source can be pending.
  logic [NUM_SRC-1:0] started;
  logic [NUM_SRC-1:0] served;
  logic [NUM_SRC-1:0] replaced;
  logic [NUM_SRC-1:0] waiting_q;
  logic [AGE_W-1:0] wait_age_q[NUM_SRC];
  logic [1:0] jobs_q[NUM_SRC];
  logic [AGE_W-1:0] job_age_q[NUM_SRC][JOBS];

  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  always_comb begin
    started = '0;
    started[start_src] = start;
    served = '0;
    served[serve_src] = serve_valid;
    replaced = arrive & waiting_q & ~started;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      for (int r = 0; r < NUM_SRC; r++) begin
        wait_age_q[r] <= '0;
        jobs_q[r] <= '0;
        for (int j = 0; j < JOBS; j++) begin
          job_age_q[r][j] <= '0;
        end
      end
    end else begin
      for (int r = 0; r < NUM_SRC; r++) begin
        automatic logic [1:0] jobs = jobs_q[r];
        automatic logic [AGE_W-1:0] ages[JOBS];
        for (int j = 0; j < JOBS; j++) begin
          ages[j] = older(job_age_q[r][j]);
        end
        if (served[r] && (jobs != '0)) begin
          ages[0] = ages[1];
          jobs = jobs - 1'b1;
        end
        if (started[r] && (jobs < 2'(JOBS))) begin
          ages[jobs[0]] = older(wait_age_q[r]);
          jobs = jobs + 1'b1;
        end
        if (!on[r]) begin
          waiting_q[r] <= 1'b0;
          jobs_q[r] <= '0;
        end else begin
          jobs_q[r] <= jobs;
          for (int j = 0; j < JOBS; j++) begin
            job_age_q[r][j] <= ages[j];
          end
          if (arrive[r]) begin
            waiting_q[r]  <= 1'b1;
            wait_age_q[r] <= '0;
          end else if (started[r]) begin
            waiting_q[r] <= 1'b0;
          end else if (waiting_q[r]) begin
            wait_age_q[r] <= older(wait_age_q[r]);
          end
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_SRC; r++) begin : g_service
    if (r < NUM_RES) begin : g_resolver
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          arrive[r] |-> !waiting_q[r] && ((jobs_q[r] == '0) || ((jobs_q[r] == 2'd1) && served[r])))
      else $error("resolver %0d: sample arrived while its previous one is unserved", r);

      assert property (@(posedge clk_i) disable iff (!rst_ni) !replaced[r])
      else $error("resolver %0d: a sample took the place of another", r);
    end else begin : g_observer
      cover_rdc_obs_replaced :
      cover property (@(posedge clk_i) disable iff (!rst_ni) replaced[r]);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) started[r] |-> waiting_q[r])
    else $error("source %0d: job started without a waiting entry", r);

    assert property (@(posedge clk_i) disable iff (!rst_ni) served[r] |-> (jobs_q[r] != '0))
    else $error("source %0d: served without a started entry", r);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started[r] && !served[r] |-> (jobs_q[r] < 2'(JOBS)))
    else $error("source %0d: a third entry started before the first was served", r);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiting_q[r] |-> (wait_age_q[r] < AGE_W'(SERVICE_LIMIT)))
    else $error("source %0d: entry waiting past %0d cycles", r, SERVICE_LIMIT);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (jobs_q[r] != '0) |-> (job_age_q[r][0] < AGE_W'(SERVICE_LIMIT)))
    else $error("source %0d: entry not served within %0d cycles", r, SERVICE_LIMIT);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid |-> on[update_obs ? RDC_SRC_W'(NUM_RES + int'(update_res[AXIS_W-1:0])) :
                                       RDC_SRC_W'(update_res)])
  else $error("update of a source that is off");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid |-> serve_valid && (update_obs == (serve_src >= RDC_SRC_W'(NUM_RES))))
  else $error("update without its serve pulse");

  // source codes that index per-source state
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (queue_count != '0) |-> (start_src < RDC_SRC_W'(NUM_SRC)))
  else $error("queue head of source %0d past the last source", $sampled(start_src));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_busy |-> (job_src < RDC_SRC_W'(NUM_SRC)))
  else $error("job of source %0d past the last source", $sampled(job_src));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      serve_valid |-> (serve_src < RDC_SRC_W'(NUM_SRC)))
  else $error("serve pulse of source %0d past the last source", $sampled(serve_src));

  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_src < RDC_SRC_W'(NUM_SRC))
  else $error("stale scan at source %0d past the last source", $sampled(scan_src));

  // queue room and power
  logic [COUNT_W+NUM_SRC-1:0] queue_next;

  always_comb begin
    queue_next = (COUNT_W + NUM_SRC)'(queue_kept);
    for (int r = 0; r < NUM_SRC; r++) begin
      queue_next = queue_next + (COUNT_W + NUM_SRC)'(push[r]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_next <= (COUNT_W + NUM_SRC)'(DEPTH))
  else $error("resolver queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_count != '0) || job_busy |-> res_busy)
  else $error("resolver work pending without res_busy");

  // Work in hand for the park entry: an entry on obs, a waiting or started observer entry or any
  // observer job, and while no resolver is on also a waiting or started resolver sample or any job.
  logic obs_work;
  logic resolver_work;

  always_comb begin
    obs_work = obs_entry || (job_busy && (job_src >= RDC_SRC_W'(NUM_RES)));
    for (int r = NUM_RES; r < NUM_SRC; r++) begin
      obs_work = obs_work || waiting_q[r] || (jobs_q[r] != '0);
    end
    resolver_work = job_busy;
    for (int r = 0; r < NUM_RES; r++) begin
      resolver_work = resolver_work || waiting_q[r] || (jobs_q[r] != '0);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_work == (obs_work || ((on[NUM_RES-1:0] == '0) && resolver_work)))
  else $error("res_work %b with observer work %b, resolver work %b and resolvers on %02h",
              $sampled(res_work), $sampled(obs_work), $sampled(resolver_work),
              $sampled(on[NUM_RES-1:0]));

  // a stopped observer slot clears its VALID at the first clocked edge
  for (genvar s = 0; s < NUM_OBS; s++) begin : g_obs_clear
    assert property (@(posedge clk_i) disable iff (!rst_ni) !on[NUM_RES+s] |=> !obs_valid[s])
    else $error("observer slot %0d VALID after a clocked edge with the slot stopped", s);
  end

  cover_rdc_obs_park_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) parked && (obs_valid != '0));

  // work that holds the park entry
  cover_rdc_obs_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) park_stop && !parked && obs_work);

  cover_rdc_res_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      park_stop && !parked && (on[NUM_RES-1:0] == '0) && resolver_work && !obs_work);

  // excitation pins
  assert property (@(posedge clk_i) !rst_ni |=> !exc && !exc_en)
  else $error("excitation pins active after a reset edge");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (on[NUM_RES-1:0] == '0) && ($past(
      on[NUM_RES-1:0]
  ) == '0) |-> !exc && !exc_en)
  else $error("excitation pins active while no resolver is on");

endmodule
