package knp_tb_pkg;

  import knp_pkg::*;
  import knp_uop_pkg::*;

  localparam logic [63:0] MEM_BASE = 64'h8000_0000;
  localparam int unsigned MEM_MAX_BYTES = 1 << 23;
  localparam int unsigned MEM_DEFAULT_BYTES = 1 << 20;

  typedef enum int {
    TRAP_NONE        = 0,
    TRAP_INSTRUCTION = 1,
    TRAP_FETCH       = 2,
    TRAP_FETCH_PAGE  = 3
  } knp_tb_trap_e;

  // one line of the spike trace
  typedef struct {
    logic [63:0]  pc;
    logic [31:0]  raw;
    logic [63:0]  next_pc;
    knp_tb_trap_e trap;
    logic [63:0]  tval;
    logic [63:0]  store_addr;
    int unsigned  store_bytes;
    logic [63:0]  store_data;
    logic [63:0]  rs1_value;
    logic [63:0]  rs2_value;
  } knp_tb_rec_t;

  // events that the back end sees, as the register block counts them
  typedef struct packed {
    logic [63:0] uops_uc;
    logic [63:0] uops_dec;
    logic [63:0] misp_cond;
    logic [63:0] misp_ind;
    logic [63:0] misp_ret;
    logic [63:0] misp_other;
    logic [63:0] misp_cond_l0;
    logic [63:0] misp_cond_bim;
    logic [63:0] misp_cond_perc;
    logic [63:0] misp_cond_none;
    logic [63:0] drop_btb;
    logic [63:0] drop_perc;
    logic [63:0] drop_ind;
  } knp_tb_events_t;

  // memory image shared by the l2 and walker models and the back end
  logic [7:0] mem[MEM_MAX_BYTES];
  longint unsigned mem_size = MEM_DEFAULT_BYTES;
  longint unsigned cycle = 0;
  int unsigned fail_count = 0;

  knp_tb_rec_t trace[$];

  // 4 KiB pages outside the image at fixed addresses (+mem_pages), for fetches at the ends of the
  // address space, and 16-bit values placed in them at load (+mem_halves, address:value)
  bit extra_page[logic [63:0]];
  logic [7:0] extra_mem[logic [63:0]];

  function automatic void tb_fail(string message);
    fail_count++;
    $display("FAIL cycle %0d: %s", cycle, message);
    $fatal(1, "stopping at the first mismatch");
  endfunction

  function automatic logic [63:0] hex_value(string text);
    logic [63:0] value;
    if ($sscanf(text, "%h", value) != 1) tb_fail($sformatf("%s is not a hex number", text));
    return value;
  endfunction

  // comma-separated hex fields of a plusarg
  function automatic void plusarg_list(string name, ref logic [63:0] values[$]);
    string text;
    int unsigned first;
    values.delete();
    if (!$value$plusargs({name, "=%s"}, text)) return;
    first = 0;
    for (int unsigned i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] != ",") continue;
      if (i == first) tb_fail($sformatf("empty field in +%s=%s", name, text));
      values.push_back(hex_value(text.substr(first, i - 1)));
      first = i + 1;
    end
  endfunction

  function automatic void extra_load();
    logic [63:0] pages[$];
    string text;
    string field;
    int unsigned first;
    int colon;
    logic [63:0] addr;
    logic [15:0] value;
    extra_page.delete();
    extra_mem.delete();
    plusarg_list("mem_pages", pages);
    foreach (pages[k]) begin
      if (pages[k][11:0] != 12'h000) tb_fail($sformatf("+mem_pages: %h is not a page", pages[k]));
      extra_page[pages[k]>>12] = 1'b1;
    end
    if (!$value$plusargs("mem_halves=%s", text)) return;
    first = 0;
    for (int unsigned i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] != ",") continue;
      field = text.substr(first, i - 1);
      first = i + 1;
      colon = -1;
      for (int j = 0; j < field.len(); j++) if (field[j] == ":") colon = j;
      if (colon < 1 || colon == field.len() - 1)
        tb_fail($sformatf("+mem_halves: field %s is not address:value", field));
      addr  = hex_value(field.substr(0, colon - 1));
      value = 16'(hex_value(field.substr(colon + 1, field.len() - 1)));
      if (!extra_page.exists(addr >> 12) || addr[0])
        tb_fail($sformatf("+mem_halves: %h lies outside +mem_pages or is odd", addr));
      extra_mem[addr]   = value[7:0];
      extra_mem[addr+1] = value[15:8];
    end
  endfunction

  function automatic void mem_load(string path);
    int fd;
    for (int unsigned i = 0; i < MEM_MAX_BYTES; i++) mem[i] = 8'h00;
    fd = $fopen(path, "r");
    if (fd == 0) tb_fail($sformatf("cannot open image %s", path));
    $fclose(fd);
    $readmemh(path, mem);
    extra_load();
  endfunction

  function automatic logic in_extra(logic [63:0] addr);
    return extra_page.exists(addr >> 12);
  endfunction

  function automatic logic in_image(logic [63:0] addr);
    return (addr >= MEM_BASE && addr < MEM_BASE + mem_size) || in_extra(addr);
  endfunction

  function automatic logic [7:0] mem_byte(logic [63:0] addr);
    if (in_extra(addr)) return extra_mem.exists(addr) ? extra_mem[addr] : 8'h00;
    if (!in_image(addr)) return 8'h00;
    return mem[int'(addr-MEM_BASE)];
  endfunction

  function automatic logic [127:0] mem_read16(logic [63:0] addr);
    logic [127:0] data;
    for (int i = 0; i < 16; i++) data[8*i+:8] = mem_byte({addr[63:4], 4'h0} + 64'(i));
    return data;
  endfunction

  function automatic logic [63:0] mem_read8(logic [63:0] addr);
    logic [63:0] data;
    for (int i = 0; i < 8; i++) data[8*i+:8] = mem_byte(addr + 64'(i));
    return data;
  endfunction

  function automatic void mem_write(logic [63:0] addr, int unsigned bytes, logic [63:0] data);
    for (int unsigned i = 0; i < bytes; i++) begin
      if (in_extra(addr + 64'(i))) extra_mem[addr+64'(i)] = data[8*i+:8];
      else if (in_image(addr + 64'(i))) mem[int'(addr+64'(i)-MEM_BASE)] = data[8*i+:8];
    end
  endfunction

  function automatic void trace_load(string path);
    int fd;
    int fields;
    knp_tb_rec_t rec;
    int trap;
    trace.delete();
    fd = $fopen(path, "r");
    if (fd == 0) tb_fail($sformatf("cannot open trace %s", path));
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h\n",
          rec.pc,
          rec.raw,
          rec.next_pc,
          trap,
          rec.tval,
          rec.store_addr,
          rec.store_bytes,
          rec.store_data,
          rec.rs1_value,
          rec.rs2_value
      );
      if (fields <= 0) break;
      if (fields != 10) tb_fail($sformatf("unparsed trace line %0d in %s", trace.size() + 1, path));
      rec.trap = knp_tb_trap_e'(trap);
      trace.push_back(rec);
    end
    $fclose(fd);
    if (trace.size() == 0) tb_fail($sformatf("empty trace %s", path));
  endfunction

  function automatic int unsigned inst_bytes(logic [31:0] raw);
    return (raw[1:0] == 2'b11) ? 4 : 2;
  endfunction

  // control-flow type of one instruction, links are x1 and x5
  function automatic knp_cfi_e cfi_of(logic [31:0] raw);
    logic [4:0] rd;
    logic [4:0] rs1;
    rd  = raw[11:7];
    rs1 = raw[19:15];
    if (raw[1:0] == 2'b11) begin
      unique case (raw[6:0])
        7'b1100011: return CFI_BRANCH;
        7'b1101111: return is_link(rd) ? CFI_CALL : CFI_JUMP;
        7'b1100111: begin
          if (raw[14:12] != 3'b000) return CFI_NONE;
          if (is_link(rd)) return CFI_CALL_IND;
          if (is_link(rs1)) return CFI_RET;
          return CFI_JUMP_IND;
        end
        default: return CFI_NONE;
      endcase
    end
    unique case ({
      raw[15:13], raw[1:0]
    })
      5'b101_01: return CFI_JUMP;
      5'b110_01, 5'b111_01: return CFI_BRANCH;
      5'b100_10: begin
        if (raw[6:2] != 5'd0 || raw[11:7] == 5'd0) return CFI_NONE;
        if (raw[12]) return CFI_CALL_IND;
        return is_link(raw[11:7]) ? CFI_RET : CFI_JUMP_IND;
      end
      default: return CFI_NONE;
    endcase
  endfunction

  function automatic logic is_fence_i(logic [31:0] raw);
    return raw[1:0] == 2'b11 && raw[6:0] == 7'b0001111 && raw[14:12] == 3'b001;
  endfunction

  function automatic logic is_sfence_vma(logic [31:0] raw);
    return raw[1:0] == 2'b11 && raw[6:0] == 7'b1110011 && raw[14:12] == 3'b000
        && raw[31:25] == 7'b0001001 && raw[11:7] == 5'd0;
  endfunction

  function automatic longint unsigned plusarg_num(string name, longint unsigned fallback);
    longint unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // a cover point of the test plan, printed for the coverage report
  function automatic logic cover_point(string name, longint unsigned count, string knob);
    longint unsigned wanted;
    wanted = plusarg_num(knob, 0);
    $display("COVER %s %0d %0d", knob, count, wanted);
    if (count >= wanted) return 1'b1;
    $display("FAIL cover point %s: %0d, at least %0d expected", name, count, wanted);
    return 1'b0;
  endfunction

  function automatic logic [63:0] plusarg_hex(string name, logic [63:0] fallback);
    logic [63:0] value;
    if ($value$plusargs({name, "=%h"}, value)) return value;
    return fallback;
  endfunction

endpackage
