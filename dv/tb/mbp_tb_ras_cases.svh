// Return-stack cases of the top-level testbench

// Deepest call depth that the true path reaches
function automatic int path_call_depth();
  int depth;
  int deepest;
  depth   = 0;
  deepest = 0;
  foreach (path_pc[i]) begin
    decoded_t d;
    d = decode(path_pc[i], path_insn[i]);
    if (!d.branch) continue;
    if (d.btype inside {BrCall, BrICall}) depth++;
    if (d.btype == BrRet) depth--;
    if (depth > deepest) deepest = depth;
  end
  return deepest;
endfunction

// A call chain through three functions in rotation, +depth calls deep (32 by default). Every
// return must be predicted once the tables are warm, also at 32 live return addresses.
task automatic test_ras_chain();
  int depth;
  int warm_records;
  int end_records;
  longint mispredicts_before;
  longint corrections_before;
  longint missed_returns_before;
  longint missed_returns;
  int returns;
  int returns_to_main;
  int return_mispredicts;
  int main_mispredicts;
  addr_t return_pcs[$];
  bit is_return[addr_t];

  // Build the chain
  if (!$value$plusargs("depth=%d", depth)) depth = 32;
  warm_records = 20000;
  build_call_chain(depth, 60000);
  if (path_call_depth() != depth)
    tb_error($sformatf(
             "the true path reaches %0d live return addresses, %0d wanted", path_call_depth(), depth
             ));
  for (int k = 0; k < 3; k++) begin
    return_pcs.push_back(label[$sformatf("ret_%0d", k)]);
    return_pcs.push_back(label[$sformatf("ret_deep_%0d", k)]);
  end
  foreach (return_pcs[k]) is_return[return_pcs[k]] = 1'b1;
  $display("ras_chain: main calls f0, f0 to f2 call in rotation down to %0d live return addresses",
           depth);

  // Warm the tables
  start_program(1'b0);
  run_until(warm_records, 400000);
  warm_records          = u_backend.retire_next;
  mispredicts_before    = u_backend.path_mispredicts;
  corrections_before    = corrections_total();
  missed_returns_before = u_decoder.corrections[CorrMissedRet];
  $display("ras_chain: warm after %0d instructions in cycle %0d, %0d mispredicts so far",
           warm_records, cycle, mispredicts_before);

  // Run the measured part
  run_until(55000, 400000);
  end_records = u_backend.retire_next;
  drain();
  missed_returns  = u_decoder.corrections[CorrMissedRet] - missed_returns_before;

  // Count returns and their mispredicts among the measured records
  returns         = 0;
  returns_to_main = 0;
  for (int i = warm_records; i < end_records; i++) begin
    if (!is_return.exists(path_pc[i])) continue;
    returns++;
    if (path_pc[i+1] == label["main_link"]) returns_to_main++;
  end
  return_mispredicts = 0;
  main_mispredicts   = 0;
  foreach (return_pcs[k]) begin
    if (!u_backend.path_repair_records.exists(return_pcs[k])) continue;
    foreach (u_backend.path_repair_records[return_pcs[k]][j]) begin
      int record;
      record = u_backend.path_repair_records[return_pcs[k]][j];
      if (record < warm_records || record >= end_records) continue;
      return_mispredicts++;
      if (path_pc[record+1] == label["main_link"]) main_mispredicts++;
      if (return_mispredicts <= 5)
        $display(
            "ras_chain: return at %h, record %0d, to %h mispredicted",
            return_pcs[k],
            record,
            path_pc[record+1]
        );
    end
  end

  // Report and judge
  $display("ras_chain: %0d returns measured (%0d to main), %0d mispredicted (%0d to main)",
           returns, returns_to_main, return_mispredicts, main_mispredicts);
  $display("ras_chain: %0d missed returns corrected by the decoder", missed_returns);
  $display("ras_chain: %0d mispredicts and %0d corrections of any branch since warm-up",
           u_backend.path_mispredicts - mispredicts_before,
           corrections_total() - corrections_before);
  if (returns < 100 * depth) tb_error($sformatf("only %0d returns measured", returns));
  if (return_mispredicts != 0 || missed_returns != 0)
    tb_error($sformatf(
             "%0d of %0d returns mispredicted and %0d missed at %0d live return addresses",
             return_mispredicts,
             returns,
             missed_returns,
             depth
             ));

  // The chain is built so that no other branch mispredicts once warm either
  if (u_backend.path_mispredicts - mispredicts_before != return_mispredicts ||
      corrections_total() - corrections_before != missed_returns)
    tb_error($sformatf(
             "%0d mispredicts and %0d corrections of other branches after warm-up",
             u_backend.path_mispredicts - mispredicts_before - return_mispredicts,
             corrections_total() - corrections_before - missed_returns
             ));
endtask
