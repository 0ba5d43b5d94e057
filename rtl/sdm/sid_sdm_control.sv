module sid_sdm_control
  import sid_pkg::*;
  import sid_sdm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic tick_i,
    input logic run_i,
    input logic [CH_PER_AXIS-1:0] active_i,
    input logic [CH_PER_AXIS-1:0] bits_i,
    input logic sample_event_i,

    // settings
    input logic [OSR_W-1:0] osr_i,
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
    output logic comb1_o,
    output logic comb2_o,
    output logic comb3_o,
    output logic write_o,
    output logic comp_comb1_o,
    output logic comp_comb2_o,
    output logic comp_comb3_o,
    output logic [SAMPLE_W-1:0] half_o,
    output logic [COMP_W-1:0] comp_half_o,
    output logic [ORDER_W-1:0] comp_order_o,
    output logic [COMP_OSR_W-1:0] comp_osr_o,
    output logic [OSR_W-1:0] osr_o,

    // comparator readiness
    output logic [CH_PER_AXIS-1:0] comp_ready_o,
    output logic [CH_PER_AXIS-1:0] comp_flush_o,

    // fresh output flags
    output logic [CH_PER_AXIS-1:0] data_fresh_o,
    output logic [CH_PER_AXIS-1:0] comp_fresh_o,

    // results
    output logic [CH_PER_AXIS-1:0] settled_o,
    output logic sample_valid_o,
    output logic comp_valid_o,
    output logic lock_lost_o,
    output logic lock_fault_o,
    output logic locked_o,
    output logic [LOSS_RUN_W-1:0] loss_run_o,
    output logic [LOSSES_W-1:0] losses_o
);

  localparam int PIPE_DEPTH = 6;
  localparam int STAGE_COMB1 = 3;
  localparam int STAGE_COMB2 = 4;
  localparam int STAGE_COMB3 = 5;

  // clamped settings
  logic [OSR_W-1:0] osr_cfg;
  logic [ORDER_W-1:0] comp_order_cfg;
  logic [COMP_OSR_W-1:0] comp_osr_cfg;

  // strobe decisions
  logic strobe;
  logic start;
  logic sample;
  logic [CH_PER_AXIS-1:0] clear_ch;
  logic [DEC_COUNT_W-1:0] count_next;
  logic boundary;
  logic force_dec;
  logic decimate;
  logic forced;
  logic restart;
  logic loss;
  logic osr_change;
  logic [CH_PER_AXIS-1:0] settled_now;
  logic comp_change;
  logic comp_restart;
  logic [COMP_COUNT_W-1:0] comp_count_next;
  logic comp_decimate;
  logic [CH_PER_AXIS-1:0] comp_ready_now;
  logic comp_valid_now;
  logic [LOSS_RUN_W-1:0] loss_run_next;

  // axis state
  logic started_q;
  logic [CH_PER_AXIS-1:0] live_q;
  logic pending_q;
  logic acquiring_q;
  logic locked_q;
  logic [DEC_COUNT_W-1:0] count_q;
  logic [OSR_W-1:0] osr_q;
  logic [LOSS_RUN_W-1:0] loss_run_q;
  logic [LOSSES_W-1:0] losses_q;
  logic [FILL_W-1:0] fill_q[CH_PER_AXIS];
  logic [ORDER_W-1:0] comp_order_q;
  logic [COMP_OSR_W-1:0] comp_osr_q;
  logic [COMP_COUNT_W-1:0] comp_count_q;
  logic [COMP_FILL_W-1:0] comp_fill_q[CH_PER_AXIS];
  logic lock_lost_q;
  logic lock_fault_q;

  // derived constants
  logic [FILL_W-1:0] span_q;
  logic [OSR_SQ_W-1:0] square_q;
  logic [SAMPLE_W-1:0] cube_q;
  logic [SAMPLE_W-1:0] half_q;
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
  logic decimate_q;
  logic forced_q;
  logic [CH_PER_AXIS-1:0] settled_dec_q;
  logic comp_decimate_q;
  logic [CH_PER_AXIS-1:0] comp_ready_q;
  logic comp_valid_dec_q;

  // outputs
  logic sample_valid_q;
  logic [CH_PER_AXIS-1:0] settled_q;
  logic comp_valid_q;
  logic [CH_PER_AXIS-1:0] data_fresh_q;
  logic [CH_PER_AXIS-1:0] comp_fresh_q;

  always_comb begin
    osr_cfg = osr_i;
    if (osr_i < OSR_LOW) begin
      osr_cfg = OSR_LOW;
    end else if (osr_i > OSR_HIGH) begin
      osr_cfg = OSR_HIGH;
    end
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

  assign count_next = count_q + 1'b1;
  assign boundary = count_next == osr_q;
  assign force_dec = pending_q || sample_event_i;
  assign decimate = sample && (boundary || force_dec);
  assign forced = sample && force_dec;
  assign restart = forced && !boundary;
  // the first event after a start only aligns the counter and is not counted as a loss
  assign loss = restart && !acquiring_q;
  assign osr_change = decimate && osr_cfg != osr_q;

  always_comb begin
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      settled_now[c] = forced && boundary && active_i[c] && !clear_ch[c] &&
          fill_q[c] + 1'b1 >= span_q;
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

  always_comb begin
    loss_run_next = loss_run_q;
    if (!run_i || start) begin
      loss_run_next = '0;
    end else if (forced && boundary) begin
      loss_run_next = '0;
    end else if (loss && loss_run_q != '1) begin
      loss_run_next = loss_run_q + 1'b1;
    end
  end

  // axis decimation state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      live_q <= '0;
      pending_q <= 1'b0;
      acquiring_q <= 1'b0;
      locked_q <= 1'b0;
      count_q <= '0;
      osr_q <= OSR_LOW;
      loss_run_q <= '0;
      losses_q <= '0;
      half_q <= '0;
      lock_lost_q <= 1'b0;
      lock_fault_q <= 1'b0;
    end else begin
      loss_run_q   <= loss_run_next;
      lock_lost_q  <= loss;
      lock_fault_q <= run_i && lock_limit_i != '0 && loss_run_next >= lock_limit_i;
      if (!run_i) begin
        started_q <= 1'b0;
        live_q <= '0;
        pending_q <= 1'b0;
        acquiring_q <= 1'b0;
        locked_q <= 1'b0;
      end else begin
        live_q <= strobe ? active_i : live_q & active_i;
        if (start) begin
          started_q <= 1'b1;
          acquiring_q <= 1'b1;
          locked_q <= 1'b0;
          count_q <= '0;
          osr_q <= osr_cfg;
          losses_q <= '0;
          if (sample_event_i) begin
            pending_q <= 1'b1;
          end
        end else if (sample) begin
          count_q <= decimate ? '0 : count_next;
          if (force_dec) begin
            pending_q <= 1'b0;
            acquiring_q <= 1'b0;
            locked_q <= boundary;
          end
          if (loss && losses_q != '1) begin
            losses_q <= losses_q + 1'b1;
          end
          if (osr_change) begin
            osr_q <= osr_cfg;
          end
          // latched before the osr takes its new value, so the offset matches the interval
          if (decimate) begin
            half_q <= cube_q >> 1;
          end
        end else if (sample_event_i) begin
          pending_q <= 1'b1;
        end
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
        if (clear_ch[c] || restart || osr_change) begin
          fill_q[c] <= '0;
        end else if (active_i[c] && fill_q[c] < span_q) begin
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

  // offsets and settling spans, recomputed from the settings in use
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      span_q <= '0;
      square_q <= '0;
      cube_q <= '0;
      comp_span_q <= '0;
      comp_square_q <= '0;
      comp_cube_q <= '0;
      comp_half_q <= '0;
    end else begin
      span_q <= FILL_W'(osr_q) + (FILL_W'(osr_q) << 1);
      square_q <= OSR_SQ_W'(osr_q) * OSR_SQ_W'(osr_q);
      cube_q <= SAMPLE_W'(square_q) * SAMPLE_W'(osr_q);
      comp_square_q <= COMP_SQ_W'(comp_osr_q) * COMP_SQ_W'(comp_osr_q);
      comp_cube_q <= COMP_W'(comp_square_q) * COMP_W'(comp_osr_q);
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
      decimate_q <= 1'b0;
      forced_q <= 1'b0;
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

  // interface outputs
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
      settled_q <= '0;
      comp_valid_q <= 1'b0;
      data_fresh_q <= '0;
      comp_fresh_q <= '0;
    end else begin
      // the pipeline is flushed at the end of a stop cycle, too late for its last stage
      sample_valid_q <= write_o && run_i;
      comp_valid_q   <= comp_comb3_o && comp_valid_dec_q && run_i;
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        if (!active_i[c]) begin
          settled_q[c] <= 1'b0;
        end else if (write_o) begin
          settled_q[c] <= settled_dec_q[c];
        end
      end

      // a result counts only when its channel was active at the strobe
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        if (!active_i[c]) begin
          data_fresh_q[c] <= 1'b0;
        end else if (write_o) begin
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

  assign clear_o = pipe_q[0] ? clear_q : '0;
  assign comp_clear_o = pipe_q[0] ? comp_clear_q : '0;
  assign bits_o = bits_q;
  assign integrate_o = pipe_q[0];
  assign stage2_o = pipe_q[1];
  assign stage3_o = pipe_q[2];
  assign comb1_o = pipe_q[STAGE_COMB1] && decimate_q;
  assign comb2_o = pipe_q[STAGE_COMB2] && decimate_q;
  assign comb3_o = pipe_q[STAGE_COMB3] && decimate_q;
  assign write_o = pipe_q[STAGE_COMB3] && forced_q;
  assign comp_comb1_o = pipe_q[STAGE_COMB1] && comp_decimate_q;
  assign comp_comb2_o = pipe_q[STAGE_COMB2] && comp_decimate_q;
  assign comp_comb3_o = pipe_q[STAGE_COMB3] && comp_decimate_q;
  assign half_o = half_q;
  assign comp_half_o = comp_half_q;
  assign comp_order_o = comp_order_q;
  assign comp_osr_o = comp_osr_q;
  assign osr_o = osr_q;

  assign comp_ready_o = comp_ready_q;
  assign comp_flush_o = comp_restart ? '1 : clear_ch;
  assign data_fresh_o = data_fresh_q;
  assign comp_fresh_o = comp_fresh_q;

  assign settled_o = settled_q;
  assign sample_valid_o = sample_valid_q;
  assign comp_valid_o = comp_valid_q;
  assign lock_lost_o = lock_lost_q;
  assign lock_fault_o = lock_fault_q;
  assign locked_o = locked_q;
  assign loss_run_o = loss_run_q;
  assign losses_o = losses_q;

endmodule
