// Wrong-path tag array cut for proofs

module mbp_wpb_tags
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input  pc_t      [WrongPathWidth-1:0] pc_i,
    input  wpb_set_t [WrongPathWidth-1:0] set_i,
    input  wpb_sel_t [WrongPathWidth-1:0] sel_i,
    output logic     [WrongPathWidth-1:0] hit_o,
    output dist_t    [WrongPathWidth-1:0] num_o,

    input logic  [WrongPathWidth-1:0] capture_i,
    input dist_t [WrongPathWidth-1:0] capture_num_i
);

  // Leave the search results undriven, so the proof script makes them free
  // in every cycle
  logic unused_inputs;

  assign unused_inputs = ^{clk_i, rst_ni, clear_i, pc_i, set_i, sel_i, capture_i, capture_num_i};

endmodule
