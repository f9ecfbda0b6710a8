// Top-level testbench definitions

package mbp_tb_pkg;
  import mbp_pkg::*;

  typedef longint unsigned addr_t;

  localparam int unsigned RobDepth = 512;
  localparam int unsigned StreamLimit = 100;
  localparam int unsigned BlockHalfwords = RegionHalfwords + 1;
  localparam addr_t ProgramBase = 64'h8000_0000;
  localparam int unsigned NumTables = 8;
  localparam int unsigned GhistRing = 1024;

  // Decoded instruction
  typedef struct packed {
    logic        branch;
    br_type_e    btype;
    logic        direct;
    addr_t       target;
    logic        rd_valid;
    reg_idx_t    rd;
    flush_kind_e flush;
  } decoded_t;

  // Fetch block handed from the I-cache to the decoder
  typedef struct packed {
    longint                          seq;
    fetch_target_t                   ft;
    logic [BlockHalfwords-1:0][15:0] hw;
  } tb_block_t;

  // Instruction in flight between the decoder and retirement
  typedef struct packed {
    longint      id;
    longint      block_seq;
    ftq_idx_t    ftq_idx;
    addr_t       pc;
    offset_t     offset;
    logic [31:0] insn;
    logic [2:0]  len;
    decoded_t    dec;
    logic        last;
    logic        pred_known;
    logic        pred_taken;
    addr_t       pred_next;
    logic        on_path;
    int          tidx;
    logic        taken;
    addr_t       next;
    logic        mispredict;
    logic        corrected;
    logic        resolved;
    longint      ready_cycle;
    logic        rd_valid;
    reg_idx_t    rd;
    longint      corr_cycle;
    logic        unrepaired;   // resolved in its retirement cycle, commits as predicted
  } tb_insn_t;

  // Restart that a repair or redirect asks of the predictor
  typedef struct packed {
    logic     valid;
    longint   request;        // cycle of the request
    logic     idx_valid;
    ftq_idx_t idx;
    logic     pc_valid;
    addr_t    pc;
    logic     check_history;
    int       taken;          // taken branches of the committed path behind the restart
    int       first;          // taken branches before the last reset
    logic     timed;          // restart must reach s1 within three cycles
    logic     flush;          // the request starts a context flush
  } tb_restart_t;

  // Squash broadcast from the back end or the decoder
  typedef struct packed {
    logic    valid;
    logic    all;        // back-end redirect or reset, drop everything
    longint  block_seq;  // keep this block up to offset
    offset_t offset;
  } tb_squash_t;

  // I-cache counts
  typedef struct packed {
    longint demand_misses;
    longint stall_cycles;
    longint pf_taken;
    longint pf_fills;
    longint pf_used;
    longint pf_unused;
  } tb_icache_stats_t;

  // ---------------------------------------------------------------------------
  // Run state shared by the models
  // ---------------------------------------------------------------------------

  longint cycle = 0;
  longint repair_cycle = -1;  // cycle of the last request that squashes younger work
  int error_count = 0;
  string first_error = "";

  function automatic void tb_error(input string message);
    error_count++;
    if (first_error == "") first_error = message;
    if (error_count <= 20) $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  function automatic addr_t byte_address(input pc_t pc);
    return {16'd0, pc, 1'b0};
  endfunction

  function automatic pc_t pc_of(input addr_t address);
    return address[PcWidth:1];
  endfunction

  function automatic addr_t region_address(input pc_t pc);
    return byte_address(pc) & ~addr_t'(31);
  endfunction

  // ---------------------------------------------------------------------------
  // Program image
  // ---------------------------------------------------------------------------

  addr_t image_base = ProgramBase;
  logic [15:0] image[];

  function automatic void image_clear(input addr_t base, input int unsigned bytes);
    image_base = base;
    image = new[bytes / 2];
    foreach (image[i]) image[i] = 16'h0001;  // c.nop
  endfunction

  function automatic logic [15:0] image_hw(input addr_t address);
    addr_t index;
    if (address < image_base) return 16'h0001;
    index = (address - image_base) >> 1;
    if (index >= addr_t'(image.size())) return 16'h0001;
    return image[index];
  endfunction

  function automatic void image_put(input addr_t address, input logic [31:0] word, input int len);
    addr_t index;
    index = (address - image_base) >> 1;
    image[index] = word[15:0];
    if (len == 4) image[index+1] = word[31:16];
  endfunction

  function automatic logic [31:0] image_word(input addr_t address);
    return {image_hw(address + 2), image_hw(address)};
  endfunction

  // ---------------------------------------------------------------------------
  // True path
  // ---------------------------------------------------------------------------

  addr_t path_pc[$];
  logic [31:0] path_insn[$];
  byte path_len[$];
  int path_rd[$];
  int taken_after[$];  // taken branches on the path up to and including record i
  logic path_bits[$];  // path bit of each taken branch
  logic hist_bits[$];  // footprint bits in the order they enter the history
  string program_name = "none";

  function automatic void path_clear();
    path_pc.delete();
    path_insn.delete();
    path_len.delete();
    path_rd.delete();
    taken_after.delete();
    path_bits.delete();
    hist_bits.delete();
  endfunction

  function automatic int insn_length(input logic [15:0] first);
    return (first[1:0] == 2'b11) ? 4 : 2;
  endfunction

  function automatic logic is_link(input logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  function automatic addr_t sext(input logic [31:0] value, input int width);
    longint v;
    v = longint'(value) << (64 - width);
    return addr_t'(v >>> (64 - width));
  endfunction

  // Decode a jalr-style transfer by its link-register hints
  function automatic br_type_e jalr_type(input logic [4:0] rd, input logic [4:0] rs1);
    if (is_link(rd) && is_link(rs1) && rd != rs1) return BrCoret;
    if (is_link(rd)) return BrICall;
    if (is_link(rs1)) return BrRet;
    return BrInd;
  endfunction

  function automatic decoded_t decode(input addr_t pc, input logic [31:0] insn);
    decoded_t d;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [31:0] imm;
    d = '0;
    d.btype = BrCond;
    d.flush = FlushNone;

    if (insn[1:0] == 2'b11) begin
      opcode = insn[6:0];
      rd = insn[11:7];
      rs1 = insn[19:15];
      funct3 = insn[14:12];
      case (opcode)
        7'h63: begin
          d.branch = 1'b1;
          d.direct = 1'b1;
          d.btype = BrCond;
          imm = {19'd0, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
          d.target = pc + sext(imm, 13);
        end
        7'h6f: begin
          d.branch = 1'b1;
          d.direct = 1'b1;
          d.btype = is_link(rd) ? BrCall : BrJump;
          imm = {11'd0, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
          d.target = pc + sext(imm, 21);
          d.rd_valid = rd != 0;
          d.rd = {1'b0, rd};
        end
        7'h67: begin
          d.branch = 1'b1;
          d.btype = jalr_type(rd, rs1);
          d.rd_valid = rd != 0;
          d.rd = {1'b0, rd};
        end
        7'h23, 7'h27: ;  // stores
        7'h0f: if (funct3 == 3'b001) d.flush = FlushFencei;
        7'h73: begin
          if (funct3 == 3'b000 && insn[31:25] == 7'b0001001) d.flush = FlushSfence;
          else if (funct3 != 3'b000) begin
            d.rd_valid = rd != 0;
            d.rd = {1'b0, rd};
          end
        end
        7'h07, 7'h43, 7'h47, 7'h4b, 7'h4f: begin
          d.rd_valid = 1'b1;
          d.rd = {1'b1, rd};
        end
        7'h53: begin
          // Compares, conversions to integer and moves to integer write x registers
          if (insn[31:27] inside {5'b10100, 5'b11000, 5'b11100}) begin
            d.rd_valid = rd != 0;
            d.rd = {1'b0, rd};
          end else begin
            d.rd_valid = 1'b1;
            d.rd = {1'b1, rd};
          end
        end
        default: begin
          d.rd_valid = rd != 0;
          d.rd = {1'b0, rd};
        end
      endcase
      return d;
    end

    // Compressed
    funct3 = insn[15:13];
    rd = insn[11:7];
    case (insn[1:0])
      2'b00: begin
        if (funct3 == 3'b001) begin
          d.rd_valid = 1'b1;
          d.rd = {3'b100, insn[4:2]} + 6'd8;
        end else if (funct3 inside {3'b000, 3'b010, 3'b011}) begin
          d.rd_valid = 1'b1;
          d.rd = {3'b000, insn[4:2]} + 6'd8;
        end
      end
      2'b01: begin
        case (funct3)
          3'b101: begin
            d.branch = 1'b1;
            d.direct = 1'b1;
            d.btype = BrJump;
            imm = {
              20'd0,
              insn[12],
              insn[8],
              insn[10:9],
              insn[6],
              insn[7],
              insn[2],
              insn[11],
              insn[5:3],
              1'b0
            };
            d.target = pc + sext(imm, 12);
          end
          3'b110, 3'b111: begin
            d.branch = 1'b1;
            d.direct = 1'b1;
            d.btype = BrCond;
            imm = {23'd0, insn[12], insn[6:5], insn[2], insn[11:10], insn[4:3], 1'b0};
            d.target = pc + sext(imm, 9);
          end
          3'b100: begin
            d.rd_valid = 1'b1;
            d.rd = {3'b000, insn[9:7]} + 6'd8;
          end
          default: begin
            d.rd_valid = rd != 0;
            d.rd = {1'b0, rd};
          end
        endcase
      end
      default: begin
        case (funct3)
          3'b000, 3'b010, 3'b011: begin
            d.rd_valid = rd != 0;
            d.rd = {1'b0, rd};
          end
          3'b001: begin
            d.rd_valid = 1'b1;
            d.rd = {1'b1, rd};
          end
          3'b100: begin
            if (insn[6:2] == 5'd0 && rd != 5'd0) begin
              d.branch = 1'b1;
              if (insn[12]) begin
                d.btype = jalr_type(5'd1, rd);
                d.rd_valid = 1'b1;
                d.rd = 6'd1;
              end else begin
                d.btype = jalr_type(5'd0, rd);
              end
            end else if (insn[6:2] != 5'd0) begin
              d.rd_valid = rd != 0;
              d.rd = {1'b0, rd};
            end
          end
          default: ;
        endcase
      end
    endcase
    return d;
  endfunction

  // Record the true path's taken branches and history bits
  function automatic addr_t footprint_bits(input addr_t branch, input addr_t target);
    // Address bits 2:1, 4:3 and 6:5 of the branch and 3:2 and 5:4 of the target
    return ((branch >> 1) ^ (branch >> 3) ^ (branch >> 5) ^ (target >> 2) ^ (target >> 4)) & 3;
  endfunction

  function automatic logic record_taken(input int i);
    decoded_t d;
    d = decode(path_pc[i], path_insn[i]);
    if (!d.branch || i + 1 >= path_pc.size()) return 1'b0;
    if (d.btype != BrCond) return 1'b1;
    return path_pc[i+1] != path_pc[i] + addr_t'(path_len[i]);
  endfunction

  function automatic void path_finish();
    int taken;
    addr_t fp;
    taken = 0;
    taken_after.delete();
    path_bits.delete();
    hist_bits.delete();
    for (int i = 0; i < path_pc.size(); i++) begin
      if (record_taken(i)) begin
        fp = footprint_bits(path_pc[i], path_pc[i+1]);
        hist_bits.push_back(fp[1]);
        hist_bits.push_back(fp[0]);
        path_bits.push_back(path_pc[i][2]);
        taken++;
      end
      taken_after.push_back(taken);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected history
  // ---------------------------------------------------------------------------

  function automatic int table_length(input int t);
    int lengths[NumTables] = '{5, 10, 20, 40, 80, 160, 320, 640};
    return lengths[t];
  endfunction

  function automatic int table_tag_width(input int t);
    int widths[NumTables] = '{8, 9, 9, 10, 10, 11, 11, 12};
    return widths[t];
  endfunction

  // History after the first taken branches of the path, with those before first not counted
  function automatic hist_ckpt_t history_after(input int taken, input int first);
    hist_ckpt_t h;
    int newest;
    int oldest;
    int length;
    int tag_width;
    logic bit_value;
    h = '0;
    newest = 2 * taken - 1;
    oldest = 2 * first;
    h.ptr = GhistPtrWidth'((2 * (taken - first)) % GhistRing);
    for (int j = 0; j < PathWidth; j++) begin
      if (taken - 1 - j >= first) h.path[j] = path_bits[taken-1-j];
    end
    for (int t = 0; t < NumTables; t++) begin
      length = table_length(t);
      tag_width = table_tag_width(t);
      for (int i = 0; i < length; i++) begin
        if (newest - i < oldest) break;
        bit_value = hist_bits[newest-i];
        if (bit_value) begin
          h.fold_idx[t][i%TageSetWidth] ^= 1'b1;
          h.fold_tag0[t][i%tag_width] ^= 1'b1;
          h.fold_tag1[t][i%(tag_width-1)] ^= 1'b1;
        end
      end
    end
    return h;
  endfunction

  function automatic string history_text(input hist_ckpt_t h);
    return $sformatf("ptr %0d path %04h idx[7] %02h tag0[7] %03h", h.ptr, h.path, h.fold_idx[7],
                     h.fold_tag0[7]);
  endfunction

  // ---------------------------------------------------------------------------
  // Trace files
  // ---------------------------------------------------------------------------

  function automatic int load_trace(input string trace_file, input string image_file);
    int fd;
    int code;
    string line;
    addr_t pc;
    addr_t base;
    logic [31:0] insn;
    int len;
    int rd;
    logic [63:0] word;
    addr_t words[$];

    path_clear();
    base = ProgramBase;

    // Read the trace records
    fd   = $fopen(trace_file, "r");
    if (fd == 0) return 0;
    while (!$feof(
        fd
    )) begin
      code = $fgets(line, fd);
      if (code <= 0) break;
      if (line.len() > 0 && line[0] == "#") begin
        if (line.substr(0, 12) == "# image base ") code = $sscanf(line, "# image base %h", base);
        if (line.substr(0, 9) == "# program ") code = $sscanf(line, "# program %s", program_name);
        continue;
      end
      code = $sscanf(line, "%h %h %d %d", pc, insn, len, rd);
      if (code != 4) continue;
      path_pc.push_back(pc);
      path_insn.push_back(insn);
      path_len.push_back(byte'(len));
      path_rd.push_back(rd);
    end
    $fclose(fd);

    // Read the image words
    fd = $fopen(image_file, "r");
    if (fd == 0) return 0;
    code = $fgets(line, fd);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h", word);
      if (code != 1) break;
      words.push_back(word);
    end
    $fclose(fd);
    image_clear(base, words.size() * 8);
    foreach (words[i]) begin
      for (int h = 0; h < 4; h++) image[4*i+h] = words[i][16*h+:16];
    end

    path_finish();
    return path_pc.size();
  endfunction

endpackage
