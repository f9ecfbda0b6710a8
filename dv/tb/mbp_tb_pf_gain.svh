// Prefetch gain on a trace

typedef struct {
  longint cycles;
  longint blocks;
  longint retired;
  tb_icache_stats_t icache;
} pf_gain_run_t;

// Empty the I-cache model, whose tags and fills outlive a reset of the unit. Both runs must
// start with a cold cache, or the second one would find the lines that the first left behind.
function automatic void pf_gain_empty_icache();
  foreach (u_icache.tag_valid[s, w]) begin
    u_icache.tag_valid[s][w] = 1'b0;
    u_icache.tag_prefetched[s][w] = 1'b0;
    u_icache.tag_used[s][w] = 0;
  end
  u_icache.misses.delete();
endfunction

// Run from the first record and count what the run adds
task automatic pf_gain_run(input string label, input int records, output pf_gain_run_t run);
  longint start_cycle;
  longint start_blocks;
  longint start_retired;
  tb_icache_stats_t start_stats;
  tb_icache_stats_t end_stats;
  start_cycle   = cycle;
  start_blocks  = u_icache.accepted;
  start_retired = u_backend.retired_total;
  start_stats   = u_icache.stats;
  run_until(records, 40 * records);
  run.cycles = cycle - start_cycle;
  run.blocks = u_icache.accepted - start_blocks;
  run.retired = u_backend.retired_total - start_retired;

  // Keep the counts of this run alone
  end_stats = u_icache.stats;
  run.icache.demand_misses = end_stats.demand_misses - start_stats.demand_misses;
  run.icache.stall_cycles = end_stats.stall_cycles - start_stats.stall_cycles;
  run.icache.pf_taken = end_stats.pf_taken - start_stats.pf_taken;
  run.icache.pf_fills = end_stats.pf_fills - start_stats.pf_fills;
  run.icache.pf_used = end_stats.pf_used - start_stats.pf_used;
  run.icache.pf_unused = end_stats.pf_unused - start_stats.pf_unused;
  icache_figures({program_name, ", ", label}, start_stats, run.cycles, run.blocks, run.retired);
endtask

// The same records run twice in one simulation, first with prefetch off and then, after a
// reset, with prefetch on. The test passes only when prefetch lowers the demand-miss stall.
task automatic test_pf_gain();
  string trace_file;
  string image_file;
  int records;
  int count;
  real saved;
  pf_gain_run_t off_run;
  pf_gain_run_t on_run;

  // Load the trace
  if (!$value$plusargs("trace=%s", trace_file) || !$value$plusargs("image=%s", image_file)) begin
    tb_error("pf_gain needs +trace= and +image=");
    return;
  end
  if (!$test$plusargs("ic_tags")) begin
    tb_error("pf_gain needs +ic_tags, without which no line misses");
    return;
  end
  count = load_trace(trace_file, image_file);
  if (count == 0) begin
    tb_error($sformatf("cannot read %s or %s", trace_file, image_file));
    return;
  end
  if (!$value$plusargs("records=%d", records) || records > count - 1) records = count - 1;
  $display("pf_gain: %s, the first %0d of %0d records in each run", program_name, records, count);

  // Run with prefetch off
  start_program(1'b0);
  apb_write(RegCtrl, 32'h0000_001f);
  $display("pf_gain: prefetch off from cycle %0d", cycle);
  pf_gain_run("prefetch off", records, off_run);

  // Empty the cache, reset the unit and the models, and run again with prefetch on
  pf_gain_empty_icache();
  u_backend.retire_next = 0;
  apply_reset(10, 1'b0, path_pc[0], path_pc[0]);
  apb_write(RegCtrl, 32'h0000_001f | CtrlPfEn);
  $display("pf_gain: prefetch on from cycle %0d", cycle);
  pf_gain_run("prefetch on", records, on_run);
  drain();

  // Compare the stall cycles of the two runs
  saved = (off_run.icache.stall_cycles == 0) ? 0.0 :
      100.0 * real'(off_run.icache.stall_cycles - on_run.icache.stall_cycles) /
      real'(off_run.icache.stall_cycles);
  $display(
      "pf_gain: %s: demand-miss stall cycles %0d with prefetch off, %0d with prefetch on (%.1f%% fewer)",
      program_name, off_run.icache.stall_cycles, on_run.icache.stall_cycles, saved);
  $display(
      "pf_gain: %s: %.3f and %.3f fetch blocks per cycle, %.3f and %.3f instructions per cycle",
      program_name, real'(off_run.blocks) / real'(off_run.cycles),
      real'(on_run.blocks) / real'(on_run.cycles), real'(off_run.retired) / real'(off_run.cycles),
      real'(on_run.retired) / real'(on_run.cycles));
  if (off_run.icache.stall_cycles == 0) tb_error("no demand-miss stall with prefetch off");
  if (on_run.icache.pf_fills == 0) tb_error("no prefetch started a fill with prefetch on");
  if (on_run.icache.stall_cycles >= off_run.icache.stall_cycles)
    tb_error($sformatf(
             "prefetch on stalls %0d cycles, not fewer than the %0d with prefetch off",
             on_run.icache.stall_cycles,
             off_run.icache.stall_cycles
             ));
endtask
