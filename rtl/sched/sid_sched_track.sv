module sid_sched_track
  import sid_pkg::*;
#(
    parameter int COUNT_W = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input sid_time_t time_i,
    input logic clear_i,

    // issued control job of the axis
    input logic push_i,
    input sid_time_t push_deadline_i,
    input logic push_late_i,
    input logic push_hold_i,
    input logic push_hyst_i,

    // write points
    input logic compares_ready_i,
    input logic vref_valid_i,
    input logic done_i,
    input logic sample_valid_i,
    input logic stats_clear_i,

    output logic late_o,
    output logic [COUNT_W-1:0] latency_last_o,
    output logic [COUNT_W-1:0] latency_max_o
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef enum logic [1:0] {
    POINT_COMPARES = 2'd0,
    POINT_VREF = 2'd1,
    POINT_DONE = 2'd2
  } point_e;

  typedef struct packed {
    logic valid;
    logic late;
    point_e point;
    sid_time_t deadline;
  } entry_t;

  // Two jobs of one axis can wait for their write points: a job can issue in the cycle after the
  // previous job's done, before that job's compares are written.
  localparam int ENTRIES = 2;

  entry_t entry_q[ENTRIES];
  entry_t entry_late[ENTRIES];
  entry_t pushed;
  logic [ENTRIES-1:0] late_now;
  logic pop;

  function automatic logic point_hit(input point_e point, input logic compares, input logic vref,
                                     input logic done);
    unique case (point)
      POINT_COMPARES: return compares;
      POINT_VREF: return vref;
      default: return done;
    endcase
  endfunction

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      sid_time_t difference;
      difference = time_i - entry_q[e].deadline;
      late_now[e] = entry_q[e].valid && !entry_q[e].late && !difference[TIME_W-1];
      entry_late[e] = entry_q[e];
      entry_late[e].late = entry_q[e].late || late_now[e];
    end

    // writes come in issue order, so only the oldest job can take one
    pop = entry_q[0].valid && point_hit(entry_q[0].point, compares_ready_i, vref_valid_i, done_i);

    pushed.valid = 1'b1;
    pushed.late = push_late_i;
    pushed.deadline = push_deadline_i;
    if (push_hold_i) begin
      pushed.point = POINT_DONE;
    end else if (push_hyst_i) begin
      pushed.point = POINT_VREF;
    end else begin
      pushed.point = POINT_COMPARES;
    end
  end

  assign late_o = |late_now;

  // in-flight jobs, oldest first; a third job drops the oldest, which has been judged already
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      for (int e = 0; e < ENTRIES; e++) begin
        entry_q[e] <= '0;
      end
    end else if (push_i) begin
      if (!entry_q[0].valid || (pop && !entry_q[1].valid)) begin
        entry_q[0] <= pushed;
        entry_q[1] <= '0;
      end else if (!pop && !entry_q[1].valid) begin
        entry_q[0] <= entry_late[0];
        entry_q[1] <= pushed;
      end else begin
        entry_q[0] <= entry_late[1];
        entry_q[1] <= pushed;
      end
    end else if (pop) begin
      entry_q[0] <= entry_late[1];
      entry_q[1] <= '0;
    end else begin
      entry_q[0] <= entry_late[0];
      entry_q[1] <= entry_late[1];
    end
  end

  // latency, sample valid to the write point of the last law
  logic hyst_q;
  logic latency_run;
  logic latency_end;
  logic [COUNT_W-1:0] latency_count;

  assign latency_end = hyst_q ? vref_valid_i : compares_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hyst_q <= 1'b0;
    end else if (push_i && !push_hold_i) begin
      hyst_q <= push_hyst_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      latency_run <= 1'b0;
      latency_count <= '0;
      latency_last_o <= '0;
      latency_max_o <= '0;
    end else begin
      if (sample_valid_i) begin
        latency_run   <= 1'b1;
        latency_count <= COUNT_W'(1);
      end else if (latency_end) begin
        latency_run <= 1'b0;
      end else if (latency_run && (latency_count != COUNT_MAX)) begin
        latency_count <= latency_count + 1'b1;
      end

      if (stats_clear_i) begin
        latency_last_o <= '0;
        latency_max_o  <= '0;
      end else if (latency_end && latency_run) begin
        latency_last_o <= latency_count;
        if (latency_count > latency_max_o) begin
          latency_max_o <= latency_count;
        end
      end
    end
  end

endmodule
