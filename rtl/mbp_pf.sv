// Instruction prefetch

`include "mbp_assert.svh"

module mbp_pf
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Only PF_EN and PF.DIST are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic flush_i,

    // The start PC below its line and the squash's last pointer are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input ftq_pf_enq_t enq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ftq_ptr_t    enq_ptr_i,
    input ftq_ptr_t    fetch_ptr_i,
    input logic        fetch_valid_i,
    input logic        fetch_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input ftq_squash_t squash_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      pf_valid_o,
    input  logic      pf_ready_i,
    output prefetch_t pf_o,
    output events_t   events_o
);

  localparam int unsigned FilterPtrWidth = $clog2(PfFilterEntries);

  typedef logic [FilterPtrWidth-1:0] filter_ptr_t;

  // One entry of the copy
  typedef struct packed {
    line_t line;
    logic  second;
    asid_t asid;
    priv_t priv;
  } copy_t;

  // A line with its translation context
  typedef struct packed {
    line_t line;
    asid_t asid;
    priv_t priv;
  } tagged_line_t;

  // Entry x lies in [first, bound) of the pointer ring
  function automatic logic in_window(input ftq_ptr_t x, input ftq_ptr_t first,
                                     input ftq_ptr_t bound);
    ftq_ptr_t offset;
    ftq_ptr_t span;
    offset = x - first;
    span   = bound - first;
    return offset < span;
  endfunction

  // Entry x lies in [first, bound) and does not leave by a fetch transfer at first
  function automatic logic in_next_window(input ftq_ptr_t x, input ftq_ptr_t first,
                                          input ftq_ptr_t bound, input logic leaving);
    return in_window(x, first, bound) && !(leaving && x == first);
  endfunction

  // Entry x lies in [first, bound]
  function automatic logic up_to(input ftq_ptr_t x, input ftq_ptr_t first, input ftq_ptr_t bound);
    ftq_ptr_t offset;
    ftq_ptr_t span;
    offset = x - first;
    span   = bound - first;
    return offset <= span;
  endfunction

  // Window
  logic                               fetch_fire;
  ftq_ptr_t                           fetch_next;
  ftq_ptr_t                           win_end;
  logic                               enabled;
  logic                               live_any;

  // Copy
  logic                               copy_write;
  copy_t                              copy_wdata;
  copy_t                              copy_rdata;

  // Scan
  ftq_ptr_t                           scan_q;
  ftq_ptr_t                           scan_d;
  ftq_ptr_t                           scan_ahead;
  ftq_ptr_t                           scan_limit;
  logic                               scan_live;
  logic                               scan_written;
  logic                               scan_near;
  logic                               scan_read;

  // Load stage
  logic                               load_valid_q;
  logic                               load_valid_d;
  ftq_ptr_t                           load_ptr_q;
  ftq_ptr_t                           load_ptr_d;
  logic                               load_upper_q;
  logic                               load_upper_d;
  line_t                              load_next_line_q;
  logic                               load_live;
  logic                               load_keep;
  logic                               load_free;
  tagged_line_t                       offer_line;
  logic                               offer;
  logic                               offer_hit_out;
  logic         [PfFilterEntries-1:0] offer_hit_filter;
  logic                               filtered;
  logic                               load_out;

  // Output register
  logic                               out_valid_q;
  logic                               out_valid_d;
  tagged_line_t                       out_line_q;
  tagged_line_t                       out_line_d;
  ftq_ptr_t                           out_ptr_q;
  ftq_ptr_t                           out_ptr_d;
  logic                               out_live;
  logic                               out_free;
  logic                               taken;
  logic                               withdrawn;

  // Filter
  logic         [PfFilterEntries-1:0] filter_valid_q;
  tagged_line_t [PfFilterEntries-1:0] filter_line_q;
  filter_ptr_t                        filter_next_q;
  logic                               filter_clear;

  events_t                            events_d;
  events_t                            events_q;

  // Bound the live entries by the pointers of the next cycle. A squash sets both
  // bounds to its first pointer and so empties the window, and a fetch transfer
  // only takes the entry at the fetch pointer out of it. The compares therefore
  // take the FTQ's pointer registers, and the late squash and handshake gate
  // their results.
  assign fetch_fire = fetch_valid_i && fetch_ready_i;
  assign fetch_next = fetch_ptr_i + ftq_ptr_t'(1);
  assign win_end = squash_i.valid ? squash_i.first : enq_ptr_i;

  assign enabled = cfg_i.pf_en && !flush_i;
  assign live_any = enabled && !squash_i.valid;

  // Write the copy from the FTQ's registered enqueue
  assign copy_write = enq_i.valid;

  always_comb begin
    copy_wdata.line   = enq_i.start_pc[PcWidth-1-:LineWidth];
    copy_wdata.second = enq_i.straddle && enq_i.start_pc[OffsetWidth];
    copy_wdata.asid   = enq_i.asid;
    copy_wdata.priv   = enq_i.priv;
  end

  mbp_ram_1r1w #(
      .Macro(1'b1),
      .Depth(FtqDepth),
      .Width($bits(copy_t))
  ) u_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (scan_read),
      .raddr_i(scan_q[FtqIdxWidth-1:0]),
      .rdata_o(copy_rdata),
      .we_i   (copy_write),
      .waddr_i(enq_i.ptr[FtqIdxWidth-1:0]),
      .wdata_i(copy_wdata)
  );

  // Output register state
  assign out_live = out_valid_q && live_any && in_next_window(
      out_ptr_q, fetch_ptr_i, enq_ptr_i, fetch_fire
  );
  assign taken = out_valid_q && pf_ready_i;
  assign withdrawn = out_valid_q && !pf_ready_i && !out_live;
  assign out_free = !out_valid_q || pf_ready_i;

  // Offer the load stage's line when the output register frees up
  assign load_live = load_valid_q && live_any && in_next_window(
      load_ptr_q, fetch_ptr_i, enq_ptr_i, fetch_fire
  );
  assign offer = load_live && out_free;

  always_comb begin
    offer_line.line = load_upper_q ? load_next_line_q : copy_rdata.line;
    offer_line.asid = copy_rdata.asid;
    offer_line.priv = copy_rdata.priv;
  end

  // Drop a line that the filter or the waiting request already holds
  assign offer_hit_out = out_valid_q && out_line_q == offer_line;

  for (genvar i = 0; i < PfFilterEntries; i++) begin : g_filter_hit
    assign offer_hit_filter[i] = filter_valid_q[i] && filter_line_q[i] == offer_line;
  end

  assign filtered = offer && (offer_hit_out || |offer_hit_filter);
  assign load_out = offer && !offer_hit_out && !(|offer_hit_filter);

  // Keep a straddling entry for its second line
  assign load_keep = offer && copy_rdata.second && !load_upper_q;
  assign load_free = !load_live || (out_free && !load_keep);

  // Read the entry at the scan pointer. The distance counts from the fetch
  // pointer of the next cycle, one less than from the register after a transfer.
  assign scan_ahead = scan_q - fetch_ptr_i;
  assign scan_limit = (cfg_i.pf_dist == '0) ? ftq_ptr_t'(1) : ftq_ptr_t'(cfg_i.pf_dist);
  assign scan_live = live_any && in_next_window(scan_q, fetch_ptr_i, enq_ptr_i, fetch_fire);
  assign scan_written = enq_i.valid && enq_i.ptr[FtqIdxWidth-1:0] == scan_q[FtqIdxWidth-1:0];
  assign scan_near = fetch_fire ? scan_ahead <= scan_limit : scan_ahead < scan_limit;
  assign scan_read = scan_live && !scan_written && scan_near && load_free;

  // Step the scan pointer and keep it inside the window. A read leaves it
  // inside. Otherwise it falls behind only when a fetch transfer passes it, and
  // it lies beyond the window only when the enqueue pointer moved back.
  always_comb begin
    if (squash_i.valid) begin
      scan_d = squash_i.first;
    end else if (!cfg_i.pf_en) begin
      scan_d = fetch_fire ? fetch_next : fetch_ptr_i;
    end else if (scan_read) begin
      scan_d = scan_q + ftq_ptr_t'(1);
    end else if (fetch_fire && scan_q == fetch_ptr_i) begin
      scan_d = fetch_next;
    end else if (!up_to(scan_q, fetch_ptr_i, enq_ptr_i)) begin
      scan_d = enq_ptr_i;
    end else begin
      scan_d = scan_q;
    end
  end

  // Fill, keep or empty the load stage
  always_comb begin
    load_valid_d = load_valid_q;
    load_ptr_d   = load_ptr_q;
    load_upper_d = load_upper_q;
    if (scan_read) begin
      load_valid_d = 1'b1;
      load_ptr_d   = scan_q;
      load_upper_d = 1'b0;
    end else if (load_keep) begin
      load_upper_d = 1'b1;
    end else if (load_free) begin
      load_valid_d = 1'b0;
    end
  end

  // Form the second line while the first is offered. The increment runs from
  // the read data into a register, because a 42-bit carry in front of the filter
  // compares would not fit the cycle.
  always_ff @(posedge clk_i) begin
    if (load_keep) load_next_line_q <= copy_rdata.line + line_t'(1);
  end

  // Load, hold or drop the request
  always_comb begin
    out_valid_d = out_live && !pf_ready_i;
    out_line_d  = out_line_q;
    out_ptr_d   = out_ptr_q;
    if (load_out) begin
      out_valid_d = 1'b1;
      out_line_d  = offer_line;
      out_ptr_d   = load_ptr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q       <= '0;
      load_valid_q <= 1'b0;
      load_ptr_q   <= '0;
      load_upper_q <= 1'b0;
      out_valid_q  <= 1'b0;
      out_line_q   <= '0;
      out_ptr_q    <= '0;
    end else begin
      scan_q       <= scan_d;
      load_valid_q <= load_valid_d;
      load_ptr_q   <= load_ptr_d;
      load_upper_q <= load_upper_d;
      out_valid_q  <= out_valid_d;
      out_line_q   <= out_line_d;
      out_ptr_q    <= out_ptr_d;
    end
  end

  assign pf_valid_o = out_valid_q;

  always_comb begin
    pf_o.line    = out_line_q.line;
    pf_o.asid    = out_line_q.asid;
    pf_o.priv    = out_line_q.priv;
    pf_o.ftq_idx = out_ptr_q[FtqIdxWidth-1:0];
  end

  // Record taken lines, oldest replaced first. A clear wins over a write.
  assign filter_clear = flush_i || !cfg_i.pf_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= '0;
      filter_next_q  <= '0;
    end else if (filter_clear) begin
      filter_valid_q <= '0;
      filter_next_q  <= '0;
    end else if (taken) begin
      filter_valid_q[filter_next_q] <= 1'b1;
      filter_next_q <= filter_next_q + filter_ptr_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (taken && !filter_clear) filter_line_q[filter_next_q] <= out_line_q;
  end

  // Count events in the cycle after they occur
  always_comb begin
    events_d              = '0;
    events_d.pf_taken     = taken;
    events_d.pf_filtered  = filtered;
    events_d.pf_withdrawn = withdrawn;
    events_d.pf_waiting   = out_valid_q && !pf_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) events_q <= '0;
    else events_q <= events_d;
  end

  assign events_o = events_q;

  // Checks
  `MBP_ASSERT_INIT(CopyFitsMacro, $bits(copy_t) == 61)
  `MBP_ASSERT_INIT(FilterIsPowerOfTwo, PfFilterEntries == 2 ** FilterPtrWidth)
  `MBP_ASSERT_KNOWN(FlushKnown, flush_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(ConfigKnown, {cfg_i.pf_en, cfg_i.pf_dist}, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(PointersKnown, {enq_ptr_i, fetch_ptr_i}, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(HandshakeKnown, {fetch_valid_i, fetch_ready_i, pf_ready_i}, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(SquashValidKnown, squash_i.valid, clk_i, rst_ni)
  `MBP_ASSERT(SquashKnown, squash_i.valid |-> !$isunknown(squash_i.first), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(EnqValidKnown, enq_i.valid, clk_i, rst_ni)
  `MBP_ASSERT(EnqKnown, enq_i.valid |-> !$isunknown(enq_i), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(RequestValidKnown, pf_valid_o, clk_i, rst_ni)
  `MBP_ASSERT(RequestKnown, pf_valid_o |-> !$isunknown(pf_o), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(EventsKnown, events_o, clk_i, rst_ni)

  // The window of a cycle becomes the FTQ's pointers in the next, except that a
  // walk removal moves the enqueue pointer back one cycle later.
  `MBP_ASSERT(RequestInWindow, pf_valid_o |-> in_window(out_ptr_q, fetch_ptr_i, $past(win_end)),
              clk_i, rst_ni)
  `MBP_ASSERT(RequestBeforeEnqueue, pf_valid_o && !in_window(enq_ptr_i, fetch_ptr_i, $past(win_end)
                                    ) |-> in_window(out_ptr_q, fetch_ptr_i, enq_ptr_i), clk_i,
              rst_ni)
  `MBP_ASSERT(PayloadHeld, pf_valid_o && !pf_ready_i |=> !pf_valid_o || $stable(pf_o), clk_i,
              rst_ni)
  `MBP_ASSERT(FallOnlyWhenWithdrawn, pf_valid_o && !pf_ready_i && !withdrawn |=> pf_valid_o, clk_i,
              rst_ni)
  `MBP_ASSERT(IdleAfterWithdrawal, withdrawn |=> !pf_valid_o, clk_i, rst_ni)
  for (genvar i = 0; i < PfFilterEntries; i++) begin : g_filter_check
    `MBP_ASSERT_NEVER(RequestInFilter,
                      pf_valid_o && filter_valid_q[i] && filter_line_q[i] == out_line_q, clk_i,
                      rst_ni)
  end
  `MBP_ASSERT(ScanInWindow, up_to(scan_q, fetch_ptr_i, $past(win_end)), clk_i, rst_ni)
  `MBP_ASSERT(OneLinePerCycle, $onehot0({load_out, filtered}), clk_i, rst_ni)

  // Withdrawal causes
  `MBP_COVER(WithdrawnByFetch,
             withdrawn && live_any && fetch_valid_i && fetch_ready_i && out_ptr_q == fetch_ptr_i,
             clk_i, rst_ni)
  `MBP_COVER(WithdrawnBySquash, withdrawn && enabled && squash_i.valid, clk_i, rst_ni)
  `MBP_COVER(WithdrawnByWalk, withdrawn && live_any && !in_window(out_ptr_q, fetch_ptr_i, enq_ptr_i
             ), clk_i, rst_ni)
  `MBP_COVER(WithdrawnByFlush, withdrawn && flush_i, clk_i, rst_ni)
  `MBP_COVER(WithdrawnByDisable, withdrawn && !cfg_i.pf_en, clk_i, rst_ni)

  // Filter, straddle and scan
  `MBP_COVER(FilterHitEntry, offer && |offer_hit_filter, clk_i, rst_ni)
  `MBP_COVER(FilterHitRequest, offer && offer_hit_out, clk_i, rst_ni)
  `MBP_COVER(SecondLineOffered, load_out && load_upper_q, clk_i, rst_ni)
  `MBP_COVER(ScanStoppedByDistance, scan_live && !scan_written && load_free && !scan_near, clk_i,
             rst_ni)
  `MBP_COVER(ScanWraps, scan_read && scan_q[FtqIdxWidth-1:0] == '1, clk_i, rst_ni)

endmodule
