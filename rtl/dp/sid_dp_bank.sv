module sid_dp_bank
  import sid_pkg::*;
  import sid_dp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [AXIS_W-1:0] axis_i,
    input logic bank_i,
    input logic write_i,
    input logic [BANK_INDEX_W-1:0] word_i,
    input sid_word_t data_i,
    input logic [NUM_AXES-1:0] active_i,
    output sid_word_t next_o[COEF_WORDS],
    output sid_coef_words_t active_o[NUM_AXES]
);

  localparam int BANKS = 2 * NUM_AXES;

  // packed, with an enable per word, so that the file is never taken for a memory, whose size
  // synthesis limits
  logic [BANKS-1:0][COEF_WORDS-1:0][WIDE_W-1:0] bank_q;
  logic [AXIS_W:0] index;

  assign index = {axis_i, bank_i};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int w = 0; w < COEF_WORDS; w++) begin
          if (write_i && index == (AXIS_W + 1)'(b) && word_i == BANK_INDEX_W'(w)) begin
            bank_q[b][w] <= data_i;
          end
        end
      end
    end
  end

  // words of the job's bank, with the write of the cycle
  always_comb begin
    for (int w = 0; w < COEF_WORDS; w++) begin
      next_o[w] = write_i && word_i == BANK_INDEX_W'(w) ? data_i : bank_q[index][w];
    end
  end

  // active bank of every axis for readback
  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      active_o[n] = bank_q[{AXIS_W'(n), active_i[n]}];
    end
  end

endmodule
