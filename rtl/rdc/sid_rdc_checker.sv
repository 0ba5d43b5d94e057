module sid_rdc_checker
  import sid_pkg::*;
#(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_RES-1:0] res_on,
    input logic [NUM_RES-1:0] res_valid,
    input logic serve_valid,
    input logic [RES_W-1:0] serve_res,
    input logic update_valid,
    input logic [RES_W-1:0] update_res,
    input logic [COUNT_W-1:0] queue_count,
    input logic [COUNT_W:0] queue_kept,
    input logic job_busy,
    input logic res_busy,
    input logic exc,
    input logic exc_en
);

  localparam int SERVICE_LIMIT = 200;
  localparam int AGE_W = 8;

  // samples of resolvers that are on, not yet served
  logic [NUM_RES-1:0] push;
  logic [NUM_RES-1:0] served;
  logic [NUM_RES-1:0] outstanding_q;
  logic [AGE_W-1:0] age_q[NUM_RES];

  always_comb begin
    push = res_valid & res_on;
    served = '0;
    served[serve_res] = serve_valid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      for (int r = 0; r < NUM_RES; r++) begin
        age_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RES; r++) begin
        if (push[r]) begin
          outstanding_q[r] <= 1'b1;
          age_q[r] <= '0;
        end else if (served[r] || !res_on[r]) begin
          outstanding_q[r] <= 1'b0;
        end else if (outstanding_q[r] && (age_q[r] != '1)) begin
          age_q[r] <= age_q[r] + 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_RES; r++) begin : g_service
    assert property (@(posedge clk_i) disable iff (!rst_ni) push[r] |-> !outstanding_q[r] || served[r])
    else $error("resolver %0d: sample arrived while its previous one is unserved", r);

    assert property (@(posedge clk_i) disable iff (!rst_ni) served[r] |-> outstanding_q[r])
    else $error("resolver %0d: served without an outstanding sample", r);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        outstanding_q[r] |-> (age_q[r] < AGE_W'(SERVICE_LIMIT)))
    else $error("resolver %0d: sample not served within %0d cycles", r, SERVICE_LIMIT);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid |-> res_on[update_res])
  else $error("update of a resolver that is off");

  // queue room and power
  logic [COUNT_W+NUM_RES-1:0] queue_next;

  always_comb begin
    queue_next = (COUNT_W + NUM_RES)'(queue_kept);
    for (int r = 0; r < NUM_RES; r++) begin
      queue_next = queue_next + (COUNT_W + NUM_RES)'(push[r]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_next <= (COUNT_W + NUM_RES)'(DEPTH))
  else $error("resolver queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_count != '0) || job_busy |-> res_busy)
  else $error("resolver work pending without res_busy");

  // excitation pins
  assert property (@(posedge clk_i) !rst_ni |=> !exc && !exc_en)
  else $error("excitation pins active after a reset edge");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (res_on == '0) && ($past(
      res_on
  ) == '0) |-> !exc && !exc_en)
  else $error("excitation pins active while no resolver is on");

endmodule
