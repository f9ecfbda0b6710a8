// Bimodal write count and history

`include "mbp_assert.svh"

module mbp_train_bim_history
  import mbp_pkg::*;
  import mbp_train_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Bimodal RAM write of this cycle
    input bim_wr_t wr_i,

    output bim_count_t count_o,

    // Row as it stands for an operation, from the writes made since its block's lookup
    input  bank_t                       find_bank_i,
    input  logic     [ BimRowWidth-1:0] find_row_i,
    input  logic     [BimHistDepth-1:0] find_recent_i,    // entries written since the lookup
    input  bim_row_t                    find_recorded_i,
    output bim_row_t                    find_row_o
);

  bim_count_t                    count_q;
  logic       [BimHistDepth-1:0] valid_q;
  bank_t                         bank_q  [BimHistDepth];
  logic       [ BimRowWidth-1:0] row_q   [BimHistDepth];
  bim_row_t                      data_q  [BimHistDepth];

  // Count every write and shift it in, newest at entry 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      valid_q <= '0;
    end else if (wr_i.valid) begin
      count_q <= count_q + bim_count_t'(1);
      valid_q <= {valid_q[BimHistDepth-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_i.valid) begin
      bank_q[0] <= wr_i.bank;
      row_q[0]  <= wr_i.row;
      data_q[0] <= wr_i.data;
      for (int unsigned i = 1; i < BimHistDepth; i++) begin
        bank_q[i] <= bank_q[i-1];
        row_q[i]  <= row_q[i-1];
        data_q[i] <= data_q[i-1];
      end
    end
  end

  assign count_o = count_q;

  // Search the writes made since the lookup, newest first
  logic [BimHistDepth-1:0] match;

  always_comb begin
    for (int unsigned i = 0; i < BimHistDepth; i++) begin
      match[i] = valid_q[i] && find_recent_i[i] && bank_q[i] == find_bank_i &&
          row_q[i] == find_row_i;
    end
  end

  always_comb begin
    find_row_o = find_recorded_i;
    for (int i = BimHistDepth - 1; i >= 0; i--) begin
      if (match[i]) find_row_o = data_q[i];
    end
  end

  `MBP_ASSERT_INIT(BimCountWide, BimCountMax < (1 << BimCountWidth) / 2)
  `MBP_ASSERT_KNOWN(BimHistKnownCount, count_q, clk_i, rst_ni)

endmodule
