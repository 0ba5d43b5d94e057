module sid_dp_checker
  import sid_pkg::*;
  import sid_dp_pkg::*;
#(
    parameter int MAX_JOB_CYCLES = 168,
    parameter int MAX_CHUNK_CYCLES = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic issue,
    input logic busy,
    input logic done,
    input logic dp_busy,
    input logic isolate_dp,
    input logic [NUM_AXES-1:0] vref_valid,
    input logic rec_valid,
    input logic hold,
    input logic prepare,
    input logic bank_write,
    input logic running,
    input logic issue_op,
    input logic select_valid,
    // only the source, destination and control fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input sid_dp_instr_t instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input sid_dp_mant_t op_a_high,
    input sid_dp_mant_t op_a_low,
    input sid_dp_mant_t op_b,
    input logic write_valid,
    input sid_dp_src_t write_dst,
    input logic fetching,
    input logic observe,
    input logic main_op,
    input logic main_end,
    input logic obs_op,
    input logic obs_valid,
    input logic [AXIS_W-1:0] obs_axis,
    input logic [AXIS_W-1:0] axis,
    input logic [AXIS_W-1:0] job_axis,
    input logic [NUM_AXES-1:0] axis_enable
);

  localparam int WRITE_LATENCY = 6;
  localparam int TRACKED = 1 << SRC_W;

  logic accepted;
  logic pending_q;
  int unsigned age_q;
  int unsigned now_q;
  int unsigned ready_q[TRACKED];
  logic vref_seen_q;
  logic read_early;
  logic write_open;
  logic observer_write;
  logic entry_write;
  logic [OBS_WAIT_W-1:0] entry_wait_q;
  logic [AXIS_W-1:0] entry_axis_q;

  // an issue while busy is ignored by the datapath
  assign accepted = issue && !busy;

  // one job at a time, done exactly once
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      age_q <= 0;
      vref_seen_q <= 1'b0;
    end else begin
      if (accepted) begin
        pending_q <= 1'b1;
        age_q <= 0;
        vref_seen_q <= 1'b0;
      end else if (done) begin
        pending_q <= 1'b0;
      end else if (pending_q) begin
        age_q <= age_q + 1;
      end
      if (vref_valid != '0) begin
        vref_seen_q <= 1'b1;
      end
    end
  end

  // the job's axis enabled in every cycle from the issue on
  logic enabled_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
    end else if (accepted) begin
      enabled_q <= axis_enable[job_axis];
    end else if (pending_q) begin
      enabled_q <= enabled_q && axis_enable[axis];
    end
  end

  // scoreboard of the static schedule
  function automatic logic reads_source(input sid_dp_bsel_e b_sel);
    return b_sel inside {B_TRIG_HI, B_TRIG_LO, B_NORM, B_RECIP, B_RSQRT, B_RSQRT_SQ};
  endfunction

  function automatic logic early(input sid_dp_src_t source, input int unsigned now,
                                 input int unsigned ready);
    return source != SRC_ZERO && now < ready;
  endfunction

  always_comb begin
    read_early = 1'b0;
    write_open = 1'b0;
    if (issue_op) begin
      read_early = early(instr.a, now_q, ready_q[instr.a]) ||
          early(instr.c, now_q, ready_q[instr.c]) || early(instr.alt, now_q, ready_q[instr.alt]) ||
          early(instr.d, now_q, ready_q[instr.d]) ||
          (reads_source(instr.b_sel) && early(instr.b_index, now_q, ready_q[instr.b_index]));
    end
    if (running && instr.ctl == CTL_EMIT) begin
      read_early = read_early || now_q < ready_q[R_VA] || now_q < ready_q[R_VB] ||
          now_q < ready_q[R_KA] || now_q < ready_q[R_KB];
    end
    if (running && (instr.ctl == CTL_FINISH || instr.ctl == CTL_REPORT)) begin
      for (int s = 0; s < TRACKED; s++) begin
        if (ready_q[s] > now_q + 1 && s != SRC_OBS_OUT_A && s != SRC_OBS_OUT_B) begin
          write_open = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= 0;
      for (int s = 0; s < TRACKED; s++) begin
        ready_q[s] <= 0;
      end
    end else begin
      now_q <= now_q + 1;
      if (issue_op && instr.dst != SRC_ZERO) begin
        ready_q[instr.dst] <= now_q + WRITE_LATENCY;
      end
    end
  end

  // the observer's temporaries and states, and its entry
  assign observer_write = write_valid && write_dst >= OBS_FIRST && write_dst <= SRC_OBS_PB;
  assign entry_write = write_valid && (write_dst == SRC_OBS_OUT_A || write_dst == SRC_OBS_OUT_B);

  // cycles after done of an observer job up to its entry, the job's axis, and the axis enabled
  // in every cycle from the issue to the cycle before the entry
  logic entry_enabled_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_wait_q <= '0;
      entry_axis_q <= '0;
      entry_enabled_q <= 1'b0;
    end else if (done && observe) begin
      entry_wait_q <= OBS_WAIT_W'(OBS_ENTRY_DELAY);
      entry_axis_q <= axis;
      entry_enabled_q <= enabled_q && axis_enable[axis];
    end else if (entry_wait_q != '0) begin
      entry_wait_q <= entry_wait_q - 1'b1;
      if (entry_wait_q != OBS_WAIT_W'(1)) begin
        entry_enabled_q <= entry_enabled_q && axis_enable[entry_axis_q];
      end
    end
  end

  // parameters of a set applied with the issue are read from the second cycle on
  assert property (@(posedge clk_i) disable iff (!rst_ni) accepted |=> !running)
  else $error("program started in the cycle after issue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> pending_q)
  else $error("done without an issued job");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> age_q < MAX_JOB_CYCLES)
  else $error("job did not complete");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q || accepted || !busy || done)
  else $error("busy without a job");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (isolate_dp || !select_valid) |=> op_a_high == '0 && op_a_low == '0 && op_b == '0)
  else $error("multiplier operands not isolated");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(vref_valid))
  else $error("vref valid for more than one axis");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vref_valid != '0 |-> pending_q && !vref_seen_q && !hold)
  else $error("vref valid outside a job, twice, or in a hold job");

  assert property (@(posedge clk_i) disable iff (!rst_ni) vref_valid != '0 |-> enabled_q)
  else $error("vref valid of a job whose axis was disabled while it ran");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid |-> done && !prepare)
  else $error("record outside done of a control job");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done && !prepare |-> rec_valid)
  else $error("control job without a record");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending_q && prepare |-> age_q < MAX_CHUNK_CYCLES && vref_valid == '0)
  else $error("preparation chunk too long or with a voltage reference");

  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_write |-> prepare && busy)
  else $error("coefficient bank written outside a preparation chunk");

  // only the entry words land after done
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_valid |-> busy || entry_write && entry_wait_q != '0)
  else $error("write back while idle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_early)
  else
    $error(
        "program reads a register before its write: a %0d, b %0d, c %0d, d %0d, dst %0d",
        $sampled(instr.a),
        $sampled(instr.b_index),
        $sampled(instr.c),
        $sampled(instr.d),
        $sampled(instr.dst)
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_op && instr.b_sel == B_COEF |-> instr.b_index < SRC_W'(COEF_WORDS))
  else $error("coefficient word %0d past the bank", $sampled(instr.b_index));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_open)
  else $error("program finishes with a write outstanding");

  // observer words fill only the slots that the program leaves empty
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(fetching && observe && main_op && !main_end && obs_op))
  else $error("observer instruction on a slot of the program");

  // one observer entry per observer job, OBS_ENTRY_DELAY cycles after done, none in other jobs
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   obs_valid == (entry_wait_q == OBS_WAIT_W'(1) && entry_enabled_q))
  else $error("observer entry missing or outside its cycle after done of an observer job");

  assert property (@(posedge clk_i) disable iff (!rst_ni) obs_valid |-> entry_enabled_q)
  else $error("observer entry of a job whose axis was disabled before it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) obs_valid |-> obs_axis == entry_axis_q)
  else $error("observer entry of another axis");

  assert property (@(posedge clk_i) disable iff (!rst_ni) observer_write |-> observe)
  else $error("observer state or temporary written by a job without the observer");

  // entry words land while their job runs or waits for its entry, ahead of obs.valid
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   entry_write |-> (busy && observe) || entry_wait_q != '0)
  else $error("observer entry written outside an observer job and its wait");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   obs_valid |-> now_q > ready_q[SRC_OBS_OUT_A] && now_q > ready_q[SRC_OBS_OUT_B])
  else $error("observer entry sent before its words landed");

  // the datapath clock runs up to the entry
  assert property (@(posedge clk_i) disable iff (!rst_ni) dp_busy == (busy || entry_wait_q != '0))
  else $error("pm.dp_busy differs from busy and the entry wait");

endmodule
