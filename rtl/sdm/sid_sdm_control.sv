module sid_sdm_control
  import sid_pkg::*;
  import sid_sdm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic tick_i,
    input logic run_i,
    input logic lend_i,
    input logic [CH_PER_AXIS-1:0] active_i,
    input logic [CH_PER_AXIS-1:0] bits_i,
    input logic sample_event_i,
    input logic [PAIRS_PER_AXIS-1:0] mark_i,

    // settings
    input logic [OSR_W-1:0] osr_i,
    input logic [OSR_W-1:0] res_osr_i[PAIRS_PER_AXIS],
    input logic [ORDER_W-1:0] comp_order_i,
    input logic [COMP_OSR_W-1:0] comp_osr_i,
    input logic [LOCK_LIMIT_W-1:0] lock_limit_i,

    // filter stage strobes
    output logic [CH_PER_AXIS-1:0] clear_o,
    output logic [CH_PER_AXIS-1:0] comp_clear_o,
    output logic [CH_PER_AXIS-1:0] bits_o,
    output logic integrate_o,
    output logic stage2_o,
    output logic stage3_o,
    output logic [CH_PER_AXIS-1:0] comb1_o,
    output logic [CH_PER_AXIS-1:0] comb2_o,
    output logic [CH_PER_AXIS-1:0] comb3_o,
    output logic [CH_PER_AXIS-1:0] write_o,
    output logic comp_comb1_o,
    output logic comp_comb2_o,
    output logic comp_comb3_o,
    output logic [SAMPLE_W-1:0] half_o[CH_PER_AXIS],
    output logic [SAMPLE_W-1:0] full_o[CH_PER_AXIS],
    output logic [COMP_W-1:0] comp_half_o,
    output logic [ORDER_W-1:0] comp_order_o,
    output logic [COMP_OSR_W-1:0] comp_osr_o,
    output logic [OSR_W-1:0] osr_o[PAIRS_PER_AXIS],

    // comparator readiness
    output logic [CH_PER_AXIS-1:0] comp_ready_o,
    output logic [CH_PER_AXIS-1:0] comp_flush_o,

    // fresh output flags
    output logic [CH_PER_AXIS-1:0] data_fresh_o,
    output logic [CH_PER_AXIS-1:0] comp_fresh_o,

    // results
    output logic [CH_PER_AXIS-1:0] settled_o,
    output logic sample_valid_o,
    output logic [PAIRS_PER_AXIS-1:0] res_valid_o,
    output logic comp_valid_o,
    output logic lock_lost_o,

    // lock state per decimation group: the whole axis in group 0, or a lent pair
    output logic [PAIRS_PER_AXIS-1:0] lock_fault_o,
    output logic [PAIRS_PER_AXIS-1:0] locked_o,
    output logic [LOSS_RUN_W-1:0] loss_run_o[PAIRS_PER_AXIS],
    output logic [LOSSES_W-1:0] losses_o[PAIRS_PER_AXIS]
);

  localparam int PIPE_DEPTH = 6;
  localparam int STAGE_COMB1 = 3;
  localparam int STAGE_COMB2 = 4;
  localparam int STAGE_COMB3 = 5;
  localparam int GROUPS = PAIRS_PER_AXIS;

  // clamped settings
  logic [ORDER_W-1:0] comp_order_cfg;
  logic [COMP_OSR_W-1:0] comp_osr_cfg;

  // strobe decisions
  logic strobe;
  logic start;
  logic sample;
  logic [CH_PER_AXIS-1:0] clear_ch;
  logic [CH_PER_AXIS-1:0] settled_now;
  logic comp_change;
  logic comp_restart;
  logic [COMP_COUNT_W-1:0] comp_count_next;
  logic comp_decimate;
  logic [CH_PER_AXIS-1:0] comp_ready_now;
  logic comp_valid_now;

  // decimation groups: group 0 decimates every channel of a motor axis, and a lending axis
  // decimates channels 2p and 2p + 1 in group p
  logic [GROUPS-1:0] group_run;
  logic [GROUPS-1:0] group_start;
  logic [GROUPS-1:0] group_sample;
  logic [GROUPS-1:0] group_event;
  logic [OSR_W-1:0] group_osr[GROUPS];
  logic [GROUPS-1:0] decimate;
  logic [GROUPS-1:0] forced;
  logic [GROUPS-1:0] boundary;
  logic [GROUPS-1:0] restart;
  logic [GROUPS-1:0] osr_change;
  logic [FILL_W-1:0] span[GROUPS];
  logic [SAMPLE_W-1:0] half[GROUPS];
  logic [SAMPLE_W-1:0] full[GROUPS];
  logic [GROUPS-1:0] lock_lost;
  logic [CH_PER_AXIS-1:0] group_of;

  // axis state
  logic started_q;
  logic [CH_PER_AXIS-1:0] live_q;
  logic [FILL_W-1:0] fill_q[CH_PER_AXIS];
  logic [ORDER_W-1:0] comp_order_q;
  logic [COMP_OSR_W-1:0] comp_osr_q;
  logic [COMP_COUNT_W-1:0] comp_count_q;
  logic [COMP_FILL_W-1:0] comp_fill_q[CH_PER_AXIS];

  // comparator constants, recomputed from the setting in use
  logic [COMP_FILL_W-1:0] comp_span_q;
  logic [COMP_SQ_W-1:0] comp_square_q;
  logic [COMP_W-1:0] comp_cube_q;
  logic [COMP_W-1:0] comp_half_q;

  // decisions held from strobe to strobe
  logic [PIPE_DEPTH-1:0] pipe_q;
  logic [CH_PER_AXIS-1:0] bits_q;
  logic [CH_PER_AXIS-1:0] clear_q;
  logic [CH_PER_AXIS-1:0] comp_clear_q;
  logic [CH_PER_AXIS-1:0] active_dec_q;
  logic [GROUPS-1:0] decimate_q;
  logic [GROUPS-1:0] forced_q;
  logic [CH_PER_AXIS-1:0] settled_dec_q;
  logic comp_decimate_q;
  logic [CH_PER_AXIS-1:0] comp_ready_q;
  logic comp_valid_dec_q;

  // outputs
  logic [GROUPS-1:0] write_group;
  logic sample_valid_q;
  logic [GROUPS-1:0] res_valid_q;
  logic [CH_PER_AXIS-1:0] settled_q;
  logic comp_valid_q;
  logic [CH_PER_AXIS-1:0] data_fresh_q;
  logic [CH_PER_AXIS-1:0] comp_fresh_q;

  always_comb begin
    comp_order_cfg = comp_order_i;
    if (comp_order_i == '0) begin
      comp_order_cfg = ORDER_ONE;
    end
    comp_osr_cfg = comp_osr_i;
    if (comp_osr_i < COMP_OSR_LOW) begin
      comp_osr_cfg = COMP_OSR_LOW;
    end else if (comp_osr_i > COMP_OSR_HIGH) begin
      comp_osr_cfg = COMP_OSR_HIGH;
    end
  end

  // strobe decisions
  assign strobe = tick_i && run_i;
  assign start = strobe && !started_q;
  assign sample = strobe && started_q;
  assign clear_ch = sample ? active_i & ~live_q : '0;

  // group sources
  always_comb begin
    group_run[0]   = run_i;
    group_event[0] = lend_i ? mark_i[0] : sample_event_i;
    group_osr[0]   = lend_i ? res_osr_i[0] : osr_i;
    for (int p = 1; p < GROUPS; p++) begin
      group_run[p]   = run_i && lend_i;
      group_event[p] = lend_i && mark_i[p];
      group_osr[p]   = res_osr_i[p];
    end
    for (int p = 0; p < GROUPS; p++) begin
      group_start[p]  = start && group_run[p];
      group_sample[p] = sample && group_run[p];
    end
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      group_of[c] = lend_i && c >= CH_PER_AXIS / GROUPS;
    end
  end

  for (genvar p = 0; p < GROUPS; p++) begin : g_group
    sid_sdm_decimation u_decimation (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .run_i(group_run[p]),
        .start_i(group_start[p]),
        .sample_i(group_sample[p]),
        .event_i(group_event[p]),
        .osr_i(group_osr[p]),
        .lock_limit_i(lock_limit_i),
        .decimate_o(decimate[p]),
        .forced_o(forced[p]),
        .boundary_o(boundary[p]),
        .restart_o(restart[p]),
        .osr_change_o(osr_change[p]),
        .osr_o(osr_o[p]),
        .span_o(span[p]),
        .half_o(half[p]),
        .full_o(full[p]),
        .locked_o(locked_o[p]),
        .lock_lost_o(lock_lost[p]),
        .lock_fault_o(lock_fault_o[p]),
        .loss_run_o(loss_run_o[p]),
        .losses_o(losses_o[p])
    );
  end

  always_comb begin
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      settled_now[c] = forced[group_of[c]] && boundary[group_of[c]] && active_i[c] &&
          !clear_ch[c] && fill_q[c] + 1'b1 >= span[group_of[c]];
    end
  end

  assign comp_change = comp_order_cfg != comp_order_q || comp_osr_cfg != comp_osr_q;
  assign comp_restart = start || (sample && comp_change);
  assign comp_count_next = comp_count_q + 1'b1;
  assign comp_decimate = sample && !comp_change && comp_count_next == comp_osr_q;

  always_comb begin
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      comp_ready_now[c] = comp_decimate && active_i[c] && !clear_ch[c] &&
          comp_fill_q[c] + 1'b1 >= comp_span_q;
    end
  end

  assign comp_valid_now = comp_decimate && (active_i != '0) && ((comp_ready_now | ~active_i) == '1);

  // axis strobe state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      live_q <= '0;
    end else if (!run_i) begin
      started_q <= 1'b0;
      live_q <= '0;
    end else begin
      live_q <= strobe ? active_i : live_q & active_i;
      if (start) begin
        started_q <= 1'b1;
      end
    end
  end

  // settling counts
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        fill_q[c] <= '0;
      end
    end else if (start) begin
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        fill_q[c] <= '0;
      end
    end else if (sample) begin
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        if (clear_ch[c] || restart[group_of[c]] || osr_change[group_of[c]]) begin
          fill_q[c] <= '0;
        end else if (active_i[c] && fill_q[c] < span[group_of[c]]) begin
          fill_q[c] <= fill_q[c] + 1'b1;
        end
      end
    end
  end

  // comparator state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      comp_order_q <= ORDER_ONE;
      comp_osr_q   <= COMP_OSR_LOW;
      comp_count_q <= '0;
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        comp_fill_q[c] <= '0;
      end
    end else if (comp_restart) begin
      comp_order_q <= comp_order_cfg;
      comp_osr_q   <= comp_osr_cfg;
      comp_count_q <= '0;
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        comp_fill_q[c] <= '0;
      end
    end else if (sample) begin
      comp_count_q <= comp_decimate ? '0 : comp_count_next;
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        if (clear_ch[c]) begin
          comp_fill_q[c] <= '0;
        end else if (active_i[c] && comp_fill_q[c] < comp_span_q) begin
          comp_fill_q[c] <= comp_fill_q[c] + 1'b1;
        end
      end
    end
  end

  // comparator offset and settling span, recomputed from the setting in use
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      comp_span_q   <= '0;
      comp_square_q <= '0;
      comp_cube_q   <= '0;
      comp_half_q   <= '0;
    end else begin
      comp_square_q <= COMP_SQ_W'(comp_osr_q) * COMP_SQ_W'(comp_osr_q);
      comp_cube_q   <= COMP_W'(comp_square_q) * COMP_W'(comp_osr_q);
      case (comp_order_q)
        ORDER_ONE: begin
          comp_span_q <= COMP_FILL_W'(comp_osr_q);
          comp_half_q <= COMP_W'(comp_osr_q) >> 1;
        end
        ORDER_TWO: begin
          comp_span_q <= COMP_FILL_W'(comp_osr_q) << 1;
          comp_half_q <= COMP_W'(comp_square_q) >> 1;
        end
        default: begin
          comp_span_q <= COMP_FILL_W'(comp_osr_q) + (COMP_FILL_W'(comp_osr_q) << 1);
          comp_half_q <= comp_cube_q >> 1;
        end
      endcase
    end
  end

  // stage pipeline, flushed while the axis is stopped
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !run_i) begin
      pipe_q <= '0;
    end else begin
      pipe_q <= {pipe_q[PIPE_DEPTH-2:0], strobe};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bits_q <= '0;
      clear_q <= '0;
      comp_clear_q <= '0;
      active_dec_q <= '0;
      decimate_q <= '0;
      forced_q <= '0;
      settled_dec_q <= '0;
      comp_decimate_q <= 1'b0;
      comp_ready_q <= '0;
      comp_valid_dec_q <= 1'b0;
    end else if (strobe) begin
      bits_q <= bits_i;
      clear_q <= start ? '1 : clear_ch;
      comp_clear_q <= comp_restart ? '1 : clear_ch;
      active_dec_q <= active_i;
      decimate_q <= decimate;
      forced_q <= forced;
      settled_dec_q <= settled_now;
      comp_decimate_q <= comp_decimate;
      comp_ready_q <= comp_ready_now;
      comp_valid_dec_q <= comp_valid_now;
    end
  end

  assign write_group = pipe_q[STAGE_COMB3] ? forced_q : '0;

  // interface outputs
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
      res_valid_q <= '0;
      settled_q <= '0;
      comp_valid_q <= 1'b0;
      data_fresh_q <= '0;
      comp_fresh_q <= '0;
    end else begin
      // the pipeline is flushed at the end of a stop cycle, too late for its last stage
      sample_valid_q <= write_group[0] && run_i && !lend_i;
      res_valid_q <= run_i && lend_i ? write_group : '0;
      comp_valid_q <= comp_comb3_o && comp_valid_dec_q && run_i;
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        if (!active_i[c]) begin
          settled_q[c] <= 1'b0;
        end else if (write_o[c]) begin
          settled_q[c] <= settled_dec_q[c];
        end
      end

      // a result counts only when its channel was active at the strobe
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        if (!active_i[c]) begin
          data_fresh_q[c] <= 1'b0;
        end else if (write_o[c]) begin
          data_fresh_q[c] <= active_dec_q[c];
        end
        if (!active_i[c] || comp_flush_o[c]) begin
          comp_fresh_q[c] <= 1'b0;
        end else if (comp_comb3_o) begin
          comp_fresh_q[c] <= active_dec_q[c];
        end
      end
    end
  end

  // per-channel strobes of its group
  always_comb begin
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      comb1_o[c] = pipe_q[STAGE_COMB1] && decimate_q[group_of[c]];
      comb2_o[c] = pipe_q[STAGE_COMB2] && decimate_q[group_of[c]];
      comb3_o[c] = pipe_q[STAGE_COMB3] && decimate_q[group_of[c]];
      write_o[c] = write_group[group_of[c]];
      half_o[c]  = half[group_of[c]];
      full_o[c]  = full[group_of[c]];
    end
  end

  assign clear_o = pipe_q[0] ? clear_q : '0;
  assign comp_clear_o = pipe_q[0] ? comp_clear_q : '0;
  assign bits_o = bits_q;
  assign integrate_o = pipe_q[0];
  assign stage2_o = pipe_q[1];
  assign stage3_o = pipe_q[2];
  assign comp_comb1_o = pipe_q[STAGE_COMB1] && comp_decimate_q;
  assign comp_comb2_o = pipe_q[STAGE_COMB2] && comp_decimate_q;
  assign comp_comb3_o = pipe_q[STAGE_COMB3] && comp_decimate_q;
  assign comp_half_o = comp_half_q;
  assign comp_order_o = comp_order_q;
  assign comp_osr_o = comp_osr_q;

  assign comp_ready_o = comp_ready_q;
  assign comp_flush_o = comp_restart ? '1 : clear_ch;
  assign data_fresh_o = data_fresh_q;
  assign comp_fresh_o = comp_fresh_q;

  assign settled_o = settled_q;
  assign sample_valid_o = sample_valid_q;
  assign res_valid_o = res_valid_q;
  assign comp_valid_o = comp_valid_q;
  assign lock_lost_o = lock_lost != '0;

endmodule
