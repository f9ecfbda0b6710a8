// Top-level ports and instance
// verilog_syntax: parse-as-module-body

pc_t                              reset_pc;
logic                             fetch_valid;
logic                             fetch_ready;
fetch_target_t                    fetch;
mp_hint_t      [    NumSlots-1:0] hint;
logic                             pf_valid;
logic                             pf_ready;
prefetch_t                        pf;
predecode_t                       predecode;
resolve_t      [ResolveWidth-1:0] resolve;
retire_t       [ RetireWidth-1:0] retire;
mp_stream_t                       mp_stream;
be_redirect_t                     be_redirect;
apb_req_t                         apb_req;
apb_rsp_t                         apb_rsp;
events_t                          events;

mbp_top dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .reset_pc_i   (reset_pc),
    .fetch_valid_o(fetch_valid),
    .fetch_ready_i(fetch_ready),
    .fetch_o      (fetch),
    .hint_o       (hint),
    .pf_valid_o   (pf_valid),
    .pf_ready_i   (pf_ready),
    .pf_o         (pf),
    .predecode_i  (predecode),
    .resolve_i    (resolve),
    .retire_i     (retire),
    .mp_stream_i  (mp_stream),
    .be_redirect_i(be_redirect),
    .apb_i        (apb_req),
    .apb_o        (apb_rsp),
    .events_o     (events)
);
