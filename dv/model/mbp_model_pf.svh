// Prefetch reference model

// Register offsets that the prefetch unit reads
localparam logic [ApbAddrWidth-1:0] PfRegCtrl = 12'h000;
localparam logic [ApbAddrWidth-1:0] PfRegDist = 12'h014;
localparam int unsigned PfEnBit = 6;
localparam logic [PfDistWidth-1:0] PfDistReset = 7'd32;

// Prefetch events in the order of events_t
typedef enum int unsigned {
  PfTaken,
  PfFiltered,
  PfWithdrawn,
  PfWaiting
} pf_event_e;

localparam int unsigned PfEvents = 4;

// Withdrawal causes, for the summary
typedef enum int unsigned {
  WdFetch,
  WdSquash,
  WdRemoval,
  WdFlush,
  WdDisable
} pf_cause_e;

localparam int unsigned PfCauses = 5;

// One entry of the prefetch copy
typedef struct packed {
  line_t line;
  logic  second;
  asid_t asid;
  priv_t priv;
} pf_copy_t;

// FTQ side, register bus and ready input of one cycle
typedef struct packed {
  logic        flush;
  ftq_squash_t squash;
  logic        fetch_fire;
  ftq_idx_t    fetch_idx;
  logic        enq_fire;
  logic        enq_idx_known;
  ftq_idx_t    enq_idx;
  logic        enq_wait;
  pc_t         enq_pc;
  logic        enq_straddle;
  asid_t       enq_asid;
  priv_t       enq_priv;
  logic        fin_redirect;
  logic        fin_drop;
  apb_req_t    apb;
  logic        pready;
  logic        ready;
} pf_cycle_t;

function automatic string pf_event_name(int unsigned e);
  case (e)
    PfTaken:     return "pf_taken";
    PfFiltered:  return "pf_filtered";
    PfWithdrawn: return "pf_withdrawn";
    default:     return "pf_waiting";
  endcase
endfunction

function automatic line_t pc_line(pc_t pc);
  return pc[PcWidth-1:5];
endfunction

class model_pf;
  mbp_model parent;

  // FTQ as the prefetch unit sees it
  ftq_ptr_t fetch_ptr;
  ftq_ptr_t enq_ptr;
  bit wait_valid;
  ftq_ptr_t wait_ptr;
  bit write_valid;
  ftq_ptr_t write_ptr;
  pf_copy_t write_data;
  pf_copy_t copy[FtqDepth];

  // Registers
  bit enable;
  logic [PfDistWidth-1:0] distance;
  bit ctrl_due;
  bit enable_due;
  bit distance_due;
  logic [PfDistWidth-1:0] distance_due_value;

  // Scan, load stage, output register and filter
  ftq_ptr_t scan_ptr;
  bit load_valid;
  ftq_ptr_t load_ptr;
  pf_copy_t load_data;
  bit load_upper;
  bit out_valid;
  ftq_ptr_t out_ptr;
  prefetch_t out;
  bit filter_valid[PfFilterEntries];
  line_t filter_line[PfFilterEntries];
  asid_t filter_asid[PfFilterEntries];
  priv_t filter_priv[PfFilterEntries];
  logic [$clog2(PfFilterEntries)-1:0] filter_next;

  // Occurrences since reset, and those of the last cycles for the event bits
  longint unsigned counted[PfEvents];
  logic [PfEvents-1:0] recent[$];

  // Figures for the summary
  longint unsigned stat_reads;
  longint unsigned stat_second_lines;
  longint unsigned stat_held_by_dist;
  longint unsigned stat_write_blocked;
  longint unsigned stat_out_hits;
  longint unsigned stat_scan_wraps;
  longint unsigned stat_causes[PfCauses];
  longint unsigned stat_resyncs;
  bit unknown_seen[4];

  function new(mbp_model parent);
    this.parent = parent;
    foreach (copy[i]) copy[i] = '0;
    reset();
  endfunction

  function void reset();
    fetch_ptr    = '0;
    enq_ptr      = '0;
    wait_valid   = 1'b0;
    wait_ptr     = '0;
    write_valid  = 1'b0;
    write_ptr    = '0;
    write_data   = '0;
    enable       = 1'b1;
    distance     = PfDistReset;
    ctrl_due     = 1'b0;
    enable_due   = 1'b0;
    distance_due = 1'b0;
    scan_ptr     = '0;
    load_valid   = 1'b0;
    load_upper   = 1'b0;
    out_valid    = 1'b0;
    out          = '0;
    out_ptr      = '0;
    foreach (filter_valid[i]) filter_valid[i] = 1'b0;
    filter_next = '0;
    foreach (counted[i]) counted[i] = 0;
    recent.delete();
  endfunction

  function bit window(ftq_ptr_t x, ftq_ptr_t from, ftq_ptr_t upto);
    return ftq_ptr_t'(x - from) < ftq_ptr_t'(upto - from);
  endfunction

  function bit filter_hit(line_t line, asid_t asid, priv_t priv);
    for (int i = 0; i < PfFilterEntries; i++) begin
      if (filter_valid[i] && filter_line[i] == line && filter_asid[i] == asid &&
          filter_priv[i] == priv)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function string request_text(logic valid, prefetch_t value);
    if (valid !== 1'b1) return $sformatf("valid %b", valid);
    return $sformatf(
        "line %h asid %h priv %0d entry %0d", value.line, value.asid, value.priv, value.ftq_idx
    );
  endfunction

  function void unknown_once(int index, string what);
    if (unknown_seen[index]) return;
    unknown_seen[index] = 1'b1;
    parent.report(ChkPf, $sformatf("%s is unknown, so the prefetch port cannot be followed", what));
  endfunction

  // Take the unit's request after a mismatch, so one fault is reported once
  function void resync(logic valid, prefetch_t seen, ftq_ptr_t from);
    stat_resyncs++;
    out_valid = valid === 1'b1;
    if (!out_valid) return;
    out     = seen;
    out_ptr = from + ftq_ptr_t'(ftq_idx_t'(seen.ftq_idx - ftq_idx_t'(from)));
  endfunction

  // Follow one cycle: compare the port, then move the unit's state to the next cycle
  function void step(pf_cycle_t in, logic seen_valid, prefetch_t seen, events_t seen_events);
    ftq_ptr_t                   first;
    ftq_ptr_t                   f;
    ftq_ptr_t                   e;
    bit                         active;
    logic                       ready;
    bit                         taken;
    bit                         withdrawn;
    bit                         waiting;
    bit                         out_free;
    bit                         load_keep;
    bit                         upper_next;
    bit                         loaded;
    bit                         filtered;
    prefetch_t                  offer;
    bit                         read;
    int unsigned                limit;
    ftq_ptr_t                   next_scan;
    bit                         removal;
    logic        [PfEvents-1:0] occurred;

    // Apply the register write of the access phase before
    if (enable_due) enable = ctrl_due;
    if (distance_due) distance = distance_due_value;
    enable_due = 1'b0;
    distance_due = 1'b0;

    // Form the fetch pointer of the next cycle and the enqueue bound
    first = in.squash.first;
    if (in.squash.valid) begin
      f = first;
      e = first;
    end else begin
      f = fetch_ptr + ftq_ptr_t'(in.fetch_fire);
      e = enq_ptr;
    end
    active = enable && !in.flush;

    // Compare the port
    if ($isunknown(seen_valid)) unknown_once(0, "pf_valid_o");
    else if (seen_valid != out_valid || (out_valid && seen !== out)) begin
      parent.report(ChkPf, $sformatf(
                    "prefetch port: expected %s, seen %s",
                    request_text(
                        out_valid, out
                    ),
                    request_text(
                        seen_valid, seen
                    )
                    ));
      resync(seen_valid, seen, fetch_ptr);
    end
    ready = in.ready;
    if ($isunknown(ready)) begin
      unknown_once(1, "pf_ready_i");
      ready = 1'b0;
    end

    // Output register
    taken     = out_valid && ready;
    withdrawn = out_valid && !ready && !(active && window(out_ptr, f, e));
    waiting   = out_valid && !ready;
    out_free  = !out_valid || taken;
    if (withdrawn) begin
      if (!enable) stat_causes[WdDisable]++;
      else if (in.flush) stat_causes[WdFlush]++;
      else if (in.squash.valid) stat_causes[WdSquash]++;
      else if (!window(out_ptr, f, f + ftq_ptr_t'(FtqDepth))) stat_causes[WdFetch]++;
      else stat_causes[WdRemoval]++;
    end

    // Load stage
    load_keep  = load_valid;
    upper_next = load_upper;
    loaded     = 1'b0;
    filtered   = 1'b0;
    offer      = '0;
    if (load_valid) begin
      if (!(active && window(load_ptr, f, e))) begin
        load_keep = 1'b0;
      end else if (out_free) begin
        offer.line    = load_upper ? load_data.line + 1'b1 : load_data.line;
        offer.asid    = load_data.asid;
        offer.priv    = load_data.priv;
        offer.ftq_idx = ftq_idx_t'(load_ptr);
        if (out_valid && out.line == offer.line && out.asid == offer.asid &&
            out.priv == offer.priv) begin
          filtered = 1'b1;
          stat_out_hits++;
        end else if (filter_hit(offer.line, offer.asid, offer.priv)) begin
          filtered = 1'b1;
        end else begin
          loaded = 1'b1;
          if (load_upper) stat_second_lines++;
        end
        if (load_data.second && !load_upper) upper_next = 1'b1;
        else load_keep = 1'b0;
      end
    end

    // Scan
    limit = (distance == 0) ? 1 : int'(distance);
    read  = active && window(scan_ptr, f, e) && !load_keep;
    if (read && write_valid && write_ptr == scan_ptr) begin
      read = 1'b0;
      stat_write_blocked++;
    end
    if (read && int'(ftq_ptr_t'(scan_ptr - f)) >= limit) begin
      read = 1'b0;
      stat_held_by_dist++;
    end
    next_scan = scan_ptr + ftq_ptr_t'(read);
    if (read && ftq_idx_t'(scan_ptr) == ftq_idx_t'(FtqDepth - 1)) stat_scan_wraps++;
    if (!enable) next_scan = f;
    else if (ftq_ptr_t'(next_scan - f) > ftq_ptr_t'(FtqDepth)) next_scan = f;
    else if (ftq_ptr_t'(next_scan - f) > ftq_ptr_t'(e - f)) next_scan = e;

    // Filter, written with the request that leaves
    if (!enable || in.flush) begin
      foreach (filter_valid[i]) filter_valid[i] = 1'b0;
      filter_next = '0;
    end else if (taken) begin
      filter_valid[filter_next] = 1'b1;
      filter_line[filter_next]  = out.line;
      filter_asid[filter_next]  = out.asid;
      filter_priv[filter_next]  = out.priv;
      filter_next++;
    end

    // Output register and load stage of the next cycle
    if (loaded) begin
      out_valid = 1'b1;
      out       = offer;
      out_ptr   = load_ptr;
    end else if (taken || withdrawn) begin
      out_valid = 1'b0;
    end
    if (read) begin
      load_valid = 1'b1;
      load_ptr   = scan_ptr;
      load_data  = copy[ftq_idx_t'(scan_ptr)];
      load_upper = 1'b0;
      stat_reads++;
    end else begin
      load_valid = load_keep;
      load_upper = upper_next;
    end
    scan_ptr = next_scan;

    // Copy write of the block accepted in the cycle before
    if (write_valid) copy[ftq_idx_t'(write_ptr)] = write_data;

    // Events
    occurred = {taken, filtered, withdrawn, waiting};
    for (int i = 0; i < PfEvents; i++) counted[i] += occurred[PfEvents-1-i];
    check_events(seen_events, occurred);

    // FTQ pointers
    if (in.fetch_fire && !in.squash.valid && in.fetch_idx != ftq_idx_t'(fetch_ptr)) begin
      parent.report(ChkPf, $sformatf(
                    "FTQ copy: transfer of entry %0d, the copy's fetch pointer is at %0d",
                    in.fetch_idx,
                    ftq_idx_t'(fetch_ptr)
                    ));
      f = {fetch_ptr[FtqPtrWidth-1], in.fetch_idx} + 1'b1;
    end
    fetch_ptr = f;
    removal   = !in.squash.valid && wait_valid && (in.fin_redirect || in.fin_drop);
    if (in.enq_fire && in.enq_idx_known && in.enq_idx != ftq_idx_t'(enq_ptr)) begin
      parent.report(ChkPf, $sformatf(
                    "FTQ copy: block accepted at entry %0d, the copy's enqueue pointer is at %0d",
                    in.enq_idx,
                    ftq_idx_t'(enq_ptr)
                    ));
      enq_ptr = {enq_ptr[FtqPtrWidth-1], in.enq_idx};
    end
    write_valid       = in.enq_fire;
    write_ptr         = enq_ptr;
    write_data.line   = pc_line(in.enq_pc);
    write_data.second = in.enq_straddle && in.enq_pc[4];
    write_data.asid   = in.enq_asid;
    write_data.priv   = in.enq_priv;
    if (in.squash.valid) enq_ptr = first;
    else if (removal) enq_ptr = in.fin_drop ? wait_ptr : wait_ptr + 1'b1;
    else if (in.enq_fire) enq_ptr++;
    if (in.squash.valid || in.fin_redirect || in.fin_drop) wait_valid = 1'b0;
    if (in.enq_fire && in.enq_wait && !in.squash.valid && !removal) begin
      wait_valid = 1'b1;
      wait_ptr   = write_ptr;
    end

    // Register write in its access phase, in effect from the next cycle
    if (in.apb.psel && in.apb.penable && in.pready && in.apb.pwrite && in.apb.pstrb[0]) begin
      if (in.apb.paddr == PfRegCtrl) begin
        enable_due = 1'b1;
        ctrl_due   = in.apb.pwdata[PfEnBit];
      end
      if (in.apb.paddr == PfRegDist) begin
        distance_due       = 1'b1;
        distance_due_value = in.apb.pwdata[PfDistWidth-1:0];
      end
    end
  endfunction

  // The control unit shows an occurrence of cycle c in events_o in cycle c + 2
  function void check_events(events_t seen_events, logic [PfEvents-1:0] occurred);
    logic [PfEvents-1:0] seen;
    logic [PfEvents-1:0] due;
    seen = {
      seen_events.pf_taken,
      seen_events.pf_filtered,
      seen_events.pf_withdrawn,
      seen_events.pf_waiting
    };
    due = (recent.size() == 2) ? recent.pop_front() : '0;
    recent.push_back(occurred);
    if ($isunknown(seen)) begin
      unknown_once(2, "a prefetch bit of events_o");
      return;
    end
    for (int i = 0; i < PfEvents; i++) begin
      if (seen[PfEvents-1-i] != due[PfEvents-1-i])
        parent.report(ChkPf, $sformatf(
                      "%s bit: expected %0b, seen %0b",
                      pf_event_name(
                          i
                      ),
                      due[PfEvents-1-i],
                      seen[PfEvents-1-i]
                      ));
    end
  endfunction

  function void summary();
    $display(
        "model: prefetch since the last reset: %0d taken, %0d filtered, %0d withdrawn, %0d waiting cycles",
        counted[PfTaken], counted[PfFiltered], counted[PfWithdrawn], counted[PfWaiting]);
    $display(
        "model: prefetch over the run: %0d copy reads, %0d second lines offered, %0d lines filtered against the output register, %0d reads held by PF.DIST, %0d by the copy write, %0d scan wraps",
        stat_reads, stat_second_lines, stat_out_hits, stat_held_by_dist, stat_write_blocked,
        stat_scan_wraps);
    $display(
        "model: prefetch withdrawals by fetch %0d, squash %0d, walk removal %0d, context flush %0d, PF_EN %0d, %0d resyncs after a mismatch",
        stat_causes[WdFetch], stat_causes[WdSquash], stat_causes[WdRemoval], stat_causes[WdFlush],
        stat_causes[WdDisable], stat_resyncs);
  endfunction
endclass
