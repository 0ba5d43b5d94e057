module sid_angle_index #(
    parameter int CPR_W = 24
) (
    input logic clk_i,
    input logic rst_ni,

    input logic restart_i,
    input logic index_edge_i,
    input logic index_reset_i,
    input logic [CPR_W-1:0] position_i,
    input logic [CPR_W-1:0] cpr_i,
    input logic [CPR_W-1:0] index_tol_i,

    output logic index_o,
    output logic index_seen_o,
    output logic [CPR_W-1:0] index_pos_o,
    output logic signed [CPR_W:0] deviation_o,
    output logic check_pass_o,
    output logic check_fail_o
);

  localparam int CHECK_W = CPR_W + 1;

  logic index_q;
  logic index_seen_q;
  logic [CPR_W-1:0] index_pos_q;
  logic [CPR_W-1:0] reference_q;
  logic check1_q;
  logic check2_q;
  logic check3_q;
  logic signed [CHECK_W-1:0] diff2_q;
  logic signed [CHECK_W-1:0] diff3_q;
  logic signed [CHECK_W-1:0] deviation_q;
  logic signed [CHECK_W-1:0] tolerance;
  logic [CHECK_W-1:0] index_diff;
  logic [CHECK_W-1:0] index_wrapped;
  logic [CHECK_W-1:0] wrap_sum;
  logic [CHECK_W-1:0] wrap_carry;
  logic [CHECK_W-1:0] fold_sub;
  logic [CHECK_W:0] fold_margin;

  // The difference is taken from the captured position a cycle after the index, together with
  // the difference plus cpr, so that the first fold is a select. The reference cannot change in
  // that cycle, because it is only set by an index that starts no check.
  sid_prefix_adder #(
      .WIDTH(CHECK_W)
  ) u_index_diff (
      .a_i({1'b0, index_pos_q}),
      .b_i(~{1'b0, reference_q}),
      .carry_i(1'b1),
      .sum_o(index_diff)
  );

  assign wrap_sum = {1'b0, index_pos_q} ^ ~{1'b0, reference_q} ^ {1'b0, cpr_i};
  assign wrap_carry = (({1'b0, index_pos_q} & ~{1'b0, reference_q}) |
      ({1'b0, index_pos_q} & {1'b0, cpr_i}) | (~{1'b0, reference_q} & {1'b0, cpr_i})) << 1;

  sid_prefix_adder #(
      .WIDTH(CHECK_W)
  ) u_index_wrapped (
      .a_i(wrap_sum),
      .b_i(wrap_carry),
      .carry_i(1'b1),
      .sum_o(index_wrapped)
  );

  // The second fold subtracts cpr and compares with cpr/2 in parallel, so that the compare only
  // selects. The margin is one bit wider, because cpr/2 - diff reaches 1.5 cpr.
  sid_prefix_adder #(
      .WIDTH(CHECK_W)
  ) u_fold_sub (
      .a_i(diff2_q),
      .b_i(~{1'b0, cpr_i}),
      .carry_i(1'b1),
      .sum_o(fold_sub)
  );

  sid_prefix_adder #(
      .WIDTH(CHECK_W + 1)
  ) u_fold_margin (
      .a_i({3'b000, cpr_i[CPR_W-1:1]}),
      .b_i(~{diff2_q[CHECK_W-1], diff2_q}),
      .carry_i(1'b1),
      .sum_o(fold_margin)
  );

  assign tolerance = $signed({1'b0, index_tol_i});
  assign check_fail_o = check3_q && ((diff3_q > tolerance) || (diff3_q < -tolerance));
  assign check_pass_o = check3_q && !check_fail_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      index_q <= 1'b0;
      index_seen_q <= 1'b0;
      index_pos_q <= '0;
      reference_q <= '0;
      check1_q <= 1'b0;
      check2_q <= 1'b0;
      check3_q <= 1'b0;
      deviation_q <= '0;
    end else begin
      index_q  <= index_edge_i;
      check1_q <= 1'b0;
      check2_q <= check1_q && !restart_i;
      check3_q <= check2_q && !restart_i;
      if (restart_i) begin
        index_seen_q <= 1'b0;
      end else if (index_edge_i) begin
        index_pos_q <= position_i;
        if (!index_seen_q) begin
          index_seen_q <= 1'b1;
          reference_q  <= index_reset_i ? '0 : position_i;
        end else begin
          check1_q <= 1'b1;
        end
      end

      // fold the difference into -cpr/2 .. cpr/2
      diff2_q <= index_diff[CHECK_W-1] ? $signed(index_wrapped) : $signed(index_diff);
      diff3_q <= fold_margin[CHECK_W] ? $signed(fold_sub) : diff2_q;
      if (check3_q) begin
        deviation_q <= diff3_q;
      end
    end
  end

  assign index_o = index_q;
  assign index_seen_o = index_seen_q;
  assign index_pos_o = index_pos_q;
  assign deviation_o = deviation_q;

endmodule
