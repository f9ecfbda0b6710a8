// Instruction prefetch, top-level cases

localparam logic [ApbAddrWidth-1:0] RegPf = 12'h014;
localparam logic [31:0] CtrlPfEn = 32'h0000_0040;

logic icache_reported = 1'b0;

// Apply +pf_off and +pf_dist after a reset, before the first fetch
task automatic pf_settings();
  int distance;
  if ($test$plusargs("pf_off")) begin
    $display("prefetch: CTRL.PF_EN cleared before traffic");
    apb_write(RegCtrl, 32'h0000_001f);
  end
  if ($value$plusargs("pf_dist=%d", distance)) begin
    $display("prefetch: PF.DIST set to %0d before traffic", distance);
    apb_write(RegPf, 32'(distance));
  end
endtask

// CTRL value with every enable set, PF_EN as the test keeps it
function automatic logic [31:0] ctrl_with_pf(input logic [31:0] value);
  return $test$plusargs("pf_off") ? value & ~CtrlPfEn : value | CtrlPfEn;
endfunction

function automatic void icache_figures(input string name, input tb_icache_stats_t from,
                                       input longint cycles, input longint blocks,
                                       input longint instructions);
  tb_icache_stats_t s;
  s = u_icache.stats;
  $display(
      "icache: %s: %0d demand misses, %0d stall cycles, %.3f fetch blocks per cycle, %.3f instructions per cycle, %0d prefetches taken, %0d started a fill, %0d prefetched lines used, %0d evicted unused",
      name, s.demand_misses - from.demand_misses, s.stall_cycles - from.stall_cycles,
      real'(blocks) / real'(cycles), real'(instructions) / real'(cycles),
      s.pf_taken - from.pf_taken, s.pf_fills - from.pf_fills, s.pf_used - from.pf_used,
      s.pf_unused - from.pf_unused);
  icache_reported = 1'b1;
endfunction

function automatic void pf_withdrawals();
  string line;
  line = "";
  foreach (u_icache.withdrawn[k]) begin
    if (k != 0) line = {line, ", "};
    line = {line, $sformatf("%s %0d", u_icache.WithdrawNames[k], u_icache.withdrawn[k])};
  end
  $display("prefetch: %s: %0d requests taken, withdrawn by %s", test_name, u_icache.stats.pf_taken,
           line);
endfunction

function automatic void pf_require(input string what, input longint value, input longint least);
  $display("prefetch: %s: %s %0d (at least %0d)", test_name, what, value, least);
  if (value < least) tb_error($sformatf("%s: %s %0d, below %0d", test_name, what, value, least));
endfunction
