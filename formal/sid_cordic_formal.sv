module sid_cordic_formal
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic en_cordic,
    input logic req_valid,
    input logic [AXIS_W-1:0] req_axis,
    input sid_pair_e req_pair,
    input logic [EVENT_TAG_W-1:0] req_tag
);

  localparam int DEPTH = 8;
  localparam int COUNT_W = $clog2(DEPTH) + 1;
  localparam int MODEL_DEPTH = 16;
  localparam int MODEL_PTR_W = $clog2(MODEL_DEPTH);
  localparam int MODEL_COUNT_W = MODEL_PTR_W + 1;
  localparam int FIRST_RESULT = 23;
  localparam int GAP_W = 6;

  typedef struct packed {
    logic [AXIS_W-1:0] axis;
    sid_pair_e pair;
    logic [EVENT_TAG_W-1:0] event_tag;
  } tag_t;

  // unit under proof
  sid_pm_if pm ();
  sid_angle_if angle ();

  always_comb begin
    pm.en_cordic = en_cordic;
    angle.req_valid = req_valid;
    angle.req_axis = req_axis;
    angle.req_pair = req_pair;
    angle.req_tag = req_tag;
    angle.req_angle = '0;
  end

  sid_cordic u_cordic (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pm(pm),
      .angle(angle)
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

  // The clock stops only while the unit is idle, so a free-running clock with the enable held high
  // during work sees the same states.
  assume property (@(posedge clk_i) !pm.cordic_busy || en_cordic);

  // reference queue of accepted tags
  tag_t [MODEL_DEPTH-1:0] model_q;
  logic [MODEL_PTR_W-1:0] model_write_q;
  logic [MODEL_PTR_W-1:0] model_read_q;
  logic [MODEL_COUNT_W-1:0] model_count_q;
  logic accept;
  tag_t model_head;

  assign accept = req_valid && angle.req_ready;
  assign model_head = model_q[model_read_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_write_q <= '0;
      model_read_q  <= '0;
      model_count_q <= '0;
    end else begin
      if (accept) begin
        model_q[model_write_q] <= '{axis: req_axis, pair: req_pair, event_tag: req_tag};
        model_write_q <= model_write_q + 1'b1;
      end
      if (angle.res_valid) begin
        model_read_q <= model_read_q + 1'b1;
      end
      model_count_q <= model_count_q + MODEL_COUNT_W'(accept) - MODEL_COUNT_W'(angle.res_valid);
    end
  end

  // cycles since the last result while work is in flight
  logic [GAP_W-1:0] gap_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || angle.res_valid || (model_count_q == '0)) begin
      gap_q <= '0;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // queue bounds
  assert property (@(posedge clk_i) !checking || (u_cordic.count_q <= COUNT_W'(DEPTH)));
  assert property (@(posedge clk_i)
      !checking || (u_cordic.count_q != COUNT_W'(DEPTH)) || !angle.req_ready);
  assert property (@(posedge clk_i) !checking || !angle.req_ready || en_cordic);

  // nothing lost, every accepted request is held somewhere
  assert property (@(posedge clk_i)
      !checking || (model_count_q == MODEL_COUNT_W'(u_cordic.count_q) +
                    MODEL_COUNT_W'(u_cordic.core_busy_q) + MODEL_COUNT_W'(u_cordic.corr_valid_q) +
                    MODEL_COUNT_W'(u_cordic.res_valid_q)));

  // results in arrival order
  assert property (@(posedge clk_i) !checking || !angle.res_valid || (model_count_q != '0));
  assert property (@(posedge clk_i)
      !checking || !angle.res_valid ||
      ((angle.res_axis == model_head.axis) && (angle.res_pair == model_head.pair) &&
       (angle.res_tag == model_head.event_tag)));

  // Each held request sits at its place in the reference queue, oldest first: result register,
  // correction, core, then the queue from its read pointer. These make the order proof inductive.
  tag_t [DEPTH-1:0] queue_tags;
  tag_t result_tag;
  tag_t corr_tag;
  tag_t core_tag;
  logic [MODEL_PTR_W-1:0] corr_place;
  logic [MODEL_PTR_W-1:0] core_place;
  logic [MODEL_PTR_W-1:0] queue_place;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      queue_tags[i] = '{
          axis: u_cordic.queue_q[i].axis,
          pair: u_cordic.queue_q[i].pair,
          event_tag: u_cordic.queue_q[i].event_tag
      };
    end
    result_tag = '{
        axis: u_cordic.res_axis_q,
        pair: u_cordic.res_pair_q,
        event_tag: u_cordic.res_tag_q
    };
    corr_tag = '{
        axis: u_cordic.corr_tag_q.axis,
        pair: u_cordic.corr_tag_q.pair,
        event_tag: u_cordic.corr_tag_q.event_tag
    };
    core_tag = '{
        axis: u_cordic.core_tag_q.axis,
        pair: u_cordic.core_tag_q.pair,
        event_tag: u_cordic.core_tag_q.event_tag
    };
    corr_place = model_read_q + MODEL_PTR_W'(u_cordic.res_valid_q);
    core_place = corr_place + MODEL_PTR_W'(u_cordic.corr_valid_q);
    queue_place = core_place + MODEL_PTR_W'(u_cordic.core_busy_q);
  end

  assert property (@(posedge clk_i)
      !checking || (model_write_q == model_read_q + MODEL_PTR_W'(model_count_q)));
  assert property (@(posedge clk_i)
      !checking || (u_cordic.write_ptr_q == u_cordic.read_ptr_q + u_cordic.count_q[COUNT_W-2:0]));
  assert property (@(posedge clk_i) !checking || !(u_cordic.res_valid_q && u_cordic.corr_valid_q));
  assert property (@(posedge clk_i)
      !checking || !u_cordic.res_valid_q || (model_q[model_read_q] == result_tag));
  assert property (@(posedge clk_i)
      !checking || !u_cordic.corr_valid_q || (model_q[corr_place] == corr_tag));
  assert property (@(posedge clk_i)
      !checking || !u_cordic.core_busy_q || (model_q[core_place] == core_tag));

  for (genvar i = 0; i < DEPTH; i++) begin : g_held
    assert property (@(posedge clk_i)
        !checking || (u_cordic.count_q <= COUNT_W'(i)) ||
        (model_q[queue_place+MODEL_PTR_W'(i)] ==
         queue_tags[u_cordic.read_ptr_q+(COUNT_W-1)'(i)]));
  end

  // a result within the first-result latency of the previous one
  assert property (@(posedge clk_i) !checking || (gap_q < GAP_W'(FIRST_RESULT)));

endmodule
