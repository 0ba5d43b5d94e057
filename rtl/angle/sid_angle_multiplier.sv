module sid_angle_multiplier #(
    parameter int A_W   = 18,
    parameter int B_W   = 18,
    parameter int OUT_W = 36
) (
    input  logic signed [  A_W-1:0] a_i,
    input  logic signed [  B_W-1:0] b_i,
    output logic        [OUT_W-1:0] sum_o,
    output logic        [OUT_W-1:0] carry_o
);

  // The product modulo 2^OUT_W comes out as a sum and a carry vector, one row per bit of b reduced
  // in carry-save adders. The final add is left to the next stage, so no carry chain is built here.
  localparam int ROWS = B_W + 1;

  // rows left after a number of carry-save levels
  function automatic int tree_rows(int levels);
    int count = ROWS;
    for (int level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int tree_depth();
    int levels = 0;
    while (tree_rows(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = tree_depth();

  logic [OUT_W-1:0] a_wide;
  logic [OUT_W-1:0] rows[ROWS];
  logic [OUT_W-1:0] tree[ROWS];
  logic [OUT_W-1:0] tree_next[ROWS];

  if (OUT_W == A_W) begin : g_same
    assign a_wide = a_i;
  end else begin : g_resize
    assign a_wide = OUT_W'(a_i);
  end

  // partial products, the top bit of b weighing -2^(B_W-1)
  always_comb begin
    for (int row = 0; row < B_W - 1; row++) begin
      rows[row] = b_i[row] ? (a_wide << row) : '0;
    end
    rows[B_W-1] = b_i[B_W-1] ? (~a_wide << (B_W - 1)) : '0;
    rows[B_W]   = OUT_W'(b_i[B_W-1]) << (B_W - 1);
  end

  // three rows to two per group and level
  always_comb begin
    tree = rows;
    for (int level = 0; level < LEVELS; level++) begin
      tree_next = '{default: '0};
      for (int group = 0; group < ROWS / 3; group++) begin
        if (3 * group + 2 < tree_rows(level)) begin
          tree_next[2*group] = tree[3*group] ^ tree[3*group+1] ^ tree[3*group+2];
          tree_next[2*group+1] = ((tree[3*group] & tree[3*group+1]) |
              (tree[3*group] & tree[3*group+2]) | (tree[3*group+1] & tree[3*group+2])) << 1;
        end
      end
      for (int extra = 0; extra < 2; extra++) begin
        if (extra < tree_rows(level) % 3) begin
          tree_next[2*(tree_rows(level)/3)+extra] = tree[3*(tree_rows(level)/3)+extra];
        end
      end
      tree = tree_next;
    end
  end

  assign sum_o   = tree[0];
  assign carry_o = tree[1];

endmodule
