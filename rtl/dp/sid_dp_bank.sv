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

  sid_word_t bank_q[BANKS][COEF_WORDS];
  logic [AXIS_W:0] index;

  assign index = {axis_i, bank_i};

  // words of the job's bank, with the write of the cycle
  always_comb begin
    for (int w = 0; w < COEF_WORDS; w++) begin
      next_o[w] = write_i && word_i == BANK_INDEX_W'(w) ? data_i : bank_q[index][w];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int w = 0; w < COEF_WORDS; w++) begin
          bank_q[b][w] <= '0;
        end
      end
    end else if (write_i) begin
      bank_q[index][word_i] <= data_i;
    end
  end

  // active bank of every axis for readback
  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int w = 0; w < COEF_WORDS; w++) begin
        active_o[n][w] = bank_q[{AXIS_W'(n), active_i[n]}][w];
      end
    end
  end

endmodule
