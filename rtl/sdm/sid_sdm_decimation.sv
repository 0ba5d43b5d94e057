module sid_sdm_decimation
  import sid_pkg::*;
  import sid_sdm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // strobes of the axis
    input logic run_i,
    input logic start_i,
    input logic sample_i,
    input logic event_i,

    // settings
    input logic [OSR_W-1:0] osr_i,
    input logic [LOCK_LIMIT_W-1:0] lock_limit_i,

    // decisions of this strobe
    output logic decimate_o,
    output logic forced_o,
    output logic boundary_o,
    output logic restart_o,
    output logic osr_change_o,

    // settings in use
    output logic [OSR_W-1:0] osr_o,
    output logic [FILL_W-1:0] span_o,
    output logic [SAMPLE_W-1:0] half_o,
    output logic [SAMPLE_W-1:0] full_o,

    // lock state
    output logic locked_o,
    output logic lock_lost_o,
    output logic lock_fault_o,
    output logic [LOSS_RUN_W-1:0] loss_run_o,
    output logic [LOSSES_W-1:0] losses_o
);

  logic [OSR_W-1:0] osr_cfg;
  logic [DEC_COUNT_W-1:0] count_next;
  logic boundary;
  logic force_dec;
  logic decimate;
  logic forced;
  logic restart;
  logic loss;
  logic osr_change;
  logic [LOSS_RUN_W-1:0] loss_run_next;

  logic pending_q;
  logic acquiring_q;
  logic locked_q;
  logic [DEC_COUNT_W-1:0] count_q;
  logic [OSR_W-1:0] osr_q;
  logic [LOSS_RUN_W-1:0] loss_run_q;
  logic [LOSSES_W-1:0] losses_q;
  logic lock_lost_q;
  logic lock_fault_q;
  logic [FILL_W-1:0] span_q;
  logic [OSR_SQ_W-1:0] square_q;
  logic [SAMPLE_W-1:0] cube_q;
  logic [SAMPLE_W-1:0] half_q;
  logic [SAMPLE_W-1:0] full_q;

  always_comb begin
    osr_cfg = osr_i;
    if (osr_i < OSR_LOW) begin
      osr_cfg = OSR_LOW;
    end else if (osr_i > OSR_HIGH) begin
      osr_cfg = OSR_HIGH;
    end
  end

  assign count_next = count_q + 1'b1;
  assign boundary = count_next == osr_q;
  assign force_dec = pending_q || event_i;
  assign decimate = sample_i && (boundary || force_dec);
  assign forced = sample_i && force_dec;
  assign restart = forced && !boundary;
  // the first event after a start only aligns the counter and is not counted as a loss
  assign loss = restart && !acquiring_q;
  assign osr_change = decimate && osr_cfg != osr_q;

  always_comb begin
    loss_run_next = loss_run_q;
    if (!run_i || start_i) begin
      loss_run_next = '0;
    end else if (forced && boundary) begin
      loss_run_next = '0;
    end else if (loss && loss_run_q != '1) begin
      loss_run_next = loss_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      acquiring_q <= 1'b0;
      locked_q <= 1'b0;
      count_q <= '0;
      osr_q <= OSR_LOW;
      loss_run_q <= '0;
      losses_q <= '0;
      half_q <= '0;
      full_q <= '0;
      lock_lost_q <= 1'b0;
      lock_fault_q <= 1'b0;
    end else begin
      loss_run_q   <= loss_run_next;
      lock_lost_q  <= loss;
      lock_fault_q <= run_i && lock_limit_i != '0 && loss_run_next >= lock_limit_i;
      if (!run_i) begin
        pending_q <= 1'b0;
        acquiring_q <= 1'b0;
        locked_q <= 1'b0;
      end else if (start_i) begin
        acquiring_q <= 1'b1;
        locked_q <= 1'b0;
        count_q <= '0;
        osr_q <= osr_cfg;
        losses_q <= '0;
        if (event_i) begin
          pending_q <= 1'b1;
        end
      end else if (sample_i) begin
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
          full_q <= cube_q;
        end
      end else if (event_i) begin
        pending_q <= 1'b1;
      end
    end
  end

  // settling span and full scale of the osr in use
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      span_q   <= '0;
      square_q <= '0;
      cube_q   <= '0;
    end else begin
      span_q   <= FILL_W'(osr_q) + (FILL_W'(osr_q) << 1);
      square_q <= OSR_SQ_W'(osr_q) * OSR_SQ_W'(osr_q);
      cube_q   <= SAMPLE_W'(square_q) * SAMPLE_W'(osr_q);
    end
  end

  assign decimate_o = decimate;
  assign forced_o = forced;
  assign boundary_o = boundary;
  assign restart_o = restart;
  assign osr_change_o = osr_change;
  assign osr_o = osr_q;
  assign span_o = span_q;
  assign half_o = half_q;
  assign full_o = full_q;
  assign locked_o = locked_q;
  assign lock_lost_o = lock_lost_q;
  assign lock_fault_o = lock_fault_q;
  assign loss_run_o = loss_run_q;
  assign losses_o = losses_q;

endmodule
