module sid_sdm_frontend
  import sid_pkg::*;
  import sid_sdm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // divider
    input logic [DIV_W-1:0] div_next_i,
    input logic [DIV_W-1:0] count_i,
    input logic load_i,
    input logic high_i,

    // settings
    input logic enable_i,
    input logic [DELAY_W-1:0] delay_i,
    input logic [STUCK_LIMIT_W-1:0] stuck_limit_i,

    // pins
    output logic sd_clk_o,
    input  logic sd_data_i,

    output logic active_o,
    output logic bit_o,
    output logic stuck_o
);

  logic gate_q;
  logic pin_q;
  logic active;
  logic [DELAY_W-1:0] delay_next;
  logic [DELAY_W-1:0] delay_q;
  logic data_sync;
  logic capture;
  logic bit_q;
  logic first_q;
  logic [STUCK_LIMIT_W-1:0] same_q;
  logic [STUCK_LIMIT_W-1:0] same_next;
  logic stuck_q;

  // pin gating, changed only in the low phase
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gate_q <= 1'b0;
      pin_q  <= 1'b0;
    end else begin
      if (!high_i) begin
        gate_q <= enable_i;
      end
      pin_q <= high_i && gate_q;
    end
  end

  assign active = enable_i && gate_q;

  // capture delay, taken with the divider
  always_comb begin
    delay_next = delay_i;
    if (delay_i > div_next_i - 1'b1) begin
      delay_next = div_next_i - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      delay_q <= delay_next;
    end else if (load_i) begin
      delay_q <= delay_next;
    end
  end

  sid_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_data_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(sd_data_i),
      .q_o(data_sync)
  );

  assign capture = count_i == delay_q;

  // bit capture and stuck-bit run length
  always_comb begin
    same_next = same_q;
    if (!active) begin
      same_next = '0;
    end else if (capture) begin
      if (first_q || data_sync != bit_q) begin
        same_next = '0;
      end else if (same_q != '1) begin
        same_next = same_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bit_q   <= 1'b0;
      first_q <= 1'b1;
      same_q  <= '0;
      stuck_q <= 1'b0;
    end else begin
      if (capture) begin
        bit_q <= data_sync;
      end
      if (!active) begin
        first_q <= 1'b1;
      end else if (capture) begin
        first_q <= 1'b0;
      end
      same_q  <= same_next;
      stuck_q <= active && stuck_limit_i != '0 && same_next >= stuck_limit_i;
    end
  end

  assign sd_clk_o = pin_q;
  assign active_o = active;
  assign bit_o = bit_q;
  assign stuck_o = stuck_q;

endmodule
