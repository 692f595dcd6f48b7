// Bench model of the SRAM wrapper of the Alphecca-MBIST specification: a physical array with
// spare rows and spare IO columns, the repair steering, and the specification's fault table.
`timescale 1ns / 1ps

// Plusargs of SRAM <INDEX> (absent means none):
//   +sram<INDEX>_init=<file>      initial content: one hex line per physical row, main rows then
//                                 spare rows, bit line b at bit b
//   +sram<INDEX>_faults=<file>    fault descriptor: CLASS A0 A1 A2 A3 VALUE PARAM per line
//   +sram<INDEX>_dump=<file>      final content in the init format, written at $finish
//   +sram<INDEX>_strict_rdata=1   rdata is X except at the sample edge (no hold)
//   +sram<INDEX>_xz_addr=<addr>   reads of that logical address return X on bit 0, Z on bit 1
module alb_tb_sram #(
    parameter integer INDEX = 0,
    parameter integer WORDS = 256,
    parameter integer WIDTH = 16,
    parameter integer MUX_LOG2 = 2,
    parameter integer SPARE_ROWS = 0,
    parameter integer SPARE_IOS = 0,
    parameter integer READ_LAT = 1,
    parameter integer ROW_W = 9,  // width of one rep_row field (the block's maximum)
    parameter integer IO_W = 5  // width of one rep_io field
) (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [$clog2(WORDS)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    input wire [WIDTH-1:0] wmask,
    output logic [WIDTH-1:0] rdata,
    input wire [(SPARE_ROWS > 0 ? SPARE_ROWS : 1)-1:0] rep_row_en,
    input wire [(SPARE_ROWS > 0 ? SPARE_ROWS : 1)*ROW_W-1:0] rep_row,
    input wire [(SPARE_IOS > 0 ? SPARE_IOS : 1)-1:0] rep_io_en,
    input wire [(SPARE_IOS > 0 ? SPARE_IOS : 1)*IO_W-1:0] rep_io
);

  localparam integer ADDR_BITS = $clog2(WORDS);
  localparam integer MUX = 1 << MUX_LOG2;
  localparam integer ROWS = WORDS >> MUX_LOG2;
  localparam integer PROWS = ROWS + SPARE_ROWS;  // physical rows, spare rows after the main rows
  localparam integer MAIN_BL = WIDTH * MUX;  // main bit lines; spare IO c's at MAIN_BL + c x MUX
  localparam integer BL = MAIN_BL + SPARE_IOS * MUX;
  localparam integer PIOS = WIDTH + SPARE_IOS;  // physical IOs (sense latches)
  localparam integer HEX_DIGITS = (BL + 3) / 4;
  localparam integer MAX_FAULTS = 256;
  localparam integer NONE = -1;

  // fault classes
  localparam integer FC_SA = 0;
  localparam integer FC_TF = 1;
  localparam integer FC_WDF = 2;
  localparam integer FC_RDF = 3;
  localparam integer FC_DRDF = 4;
  localparam integer FC_IRF = 5;
  localparam integer FC_DRF = 6;
  localparam integer FC_SOF = 7;
  localparam integer FC_CFIN = 8;
  localparam integer FC_CFID = 9;
  localparam integer FC_CFST = 10;
  localparam integer FC_AF_NONE = 11;
  localparam integer FC_AF_OTHER = 12;
  localparam integer FC_AF_MULTI = 13;
  localparam integer FC_ROW = 14;
  localparam integer FC_IO = 15;

  initial begin
    if (WORDS != (1 << ADDR_BITS) || MUX_LOG2 < 0 || ROWS < 1 || (ROWS << MUX_LOG2) != WORDS)
      $fatal(1, "alb_tb_sram %0d: WORDS must be a power of two, at least the mux", INDEX);
    if (SPARE_ROWS < 0 || SPARE_ROWS > 2 || SPARE_IOS < 0 || SPARE_IOS > 2)
      $fatal(1, "alb_tb_sram %0d: spare rows and IOs are 0..2", INDEX);
    if (READ_LAT < 1 || READ_LAT > 2) $fatal(1, "alb_tb_sram %0d: READ_LAT is 1 or 2", INDEX);
    if ((1 << ROW_W) < ROWS || (1 << IO_W) < WIDTH)
      $fatal(1, "alb_tb_sram %0d: repair fields too narrow", INDEX);
  end

  // ---------------------------------------------------------------- cell store
  logic [BL-1:0] cells[PROWS];
  logic [BL-1:0] stuck_mask[PROWS];  // SA cells and line faults
  logic [BL-1:0] stuck_value[PROWS];
  logic [BL-1:0] defect[PROWS];  // defective cells, for steering_ok()
  bit cell_fault_row[PROWS];  // the row has a cell fault of a read or write class
  logic [PIOS-1:0] sense_latch = '0;  // persists across load calls
  int cycle = 0;  // rising edges since time 0

  // ---------------------------------------------------------------- fault table
  int num_faults = 0;
  int f_class[MAX_FAULTS];
  int f_a0[MAX_FAULTS];
  int f_a1[MAX_FAULTS];
  int f_a2[MAX_FAULTS];
  int f_a3[MAX_FAULTS];
  int f_value[MAX_FAULTS];
  int f_param[MAX_FAULTS];
  int f_last_write[MAX_FAULTS];  // DRF: cycle of the cell's last write
  logic f_aggr_before[MAX_FAULTS];  // coupling: aggressor before the operation

  bit strict_rdata = 1'b0;
  int xz_addr = NONE;

  function automatic string key(input string name);
    return $sformatf("sram%0d_%s=", INDEX, name);
  endfunction

  function automatic bit is_cell_class(input int cls);
    return cls <= FC_SOF;
  endfunction

  function automatic bit is_coupling(input int cls);
    return cls == FC_CFIN || cls == FC_CFID || cls == FC_CFST;
  endfunction

  // Class name to code (an if chain: Icarus compares strings in a case badly).
  function automatic int class_code(input string name);
    int code;
    code = NONE;
    if (name == "SA") code = FC_SA;
    if (name == "TF") code = FC_TF;
    if (name == "WDF") code = FC_WDF;
    if (name == "RDF") code = FC_RDF;
    if (name == "DRDF") code = FC_DRDF;
    if (name == "IRF") code = FC_IRF;
    if (name == "DRF") code = FC_DRF;
    if (name == "SOF") code = FC_SOF;
    if (name == "CFIN") code = FC_CFIN;
    if (name == "CFID") code = FC_CFID;
    if (name == "CFST") code = FC_CFST;
    if (name == "AF_NONE") code = FC_AF_NONE;
    if (name == "AF_OTHER") code = FC_AF_OTHER;
    if (name == "AF_MULTI") code = FC_AF_MULTI;
    if (name == "ROW") code = FC_ROW;
    if (name == "IO") code = FC_IO;
    return code;
  endfunction

  // Physical IO of a bit line: main IO bl / MUX, spare IO c after the main IOs.
  function automatic int io_of(input int bl);
    return (bl < MAIN_BL) ? (bl >> MUX_LOG2) : WIDTH + ((bl - MAIN_BL) >> MUX_LOG2);
  endfunction

  // Bit line of physical IO io at column x.
  function automatic int bl_of(input int io, input int x);
    return (io < WIDTH) ? io * MUX + x : MAIN_BL + (io - WIDTH) * MUX + x;
  endfunction

  // ---------------------------------------------------------------- steering (repair port)
  // Spare row replacing a main row, lower index first; NONE if the row is not repaired.
  function automatic int spare_row_of(input int row);
    int r;
    int found;
    found = NONE;
    for (r = SPARE_ROWS - 1; r >= 0; r = r - 1)
    if (rep_row_en[r] === 1'b1 && rep_row[r*ROW_W+:ROW_W] === ROW_W'(row)) found = r;
    return found;
  endfunction

  // Spare IO replacing data bit i, lower index first; NONE if the IO is not repaired.
  function automatic int spare_io_of(input int i);
    int c;
    int found;
    found = NONE;
    for (c = SPARE_IOS - 1; c >= 0; c = c - 1)
    if (rep_io_en[c] === 1'b1 && rep_io[c*IO_W+:IO_W] === IO_W'(i)) found = c;
    return found;
  endfunction

  // Bit line that data bit i at column x uses: the spare IO column if IO i is repaired.
  function automatic int steer_bl(input int i, input int x);
    int c;
    c = spare_io_of(i);
    return (c == NONE) ? i * MUX + x : MAIN_BL + c * MUX + x;
  endfunction

  // Targets of one access, {physical row, column}: none, one or two (address decoder faults).
  int tgt_count;
  int tgt_row[2];
  int tgt_col[2];

  task automatic resolve(input int address);
    int row;
    int col;
    int spare;
    int f;
    int af;
    row = address >> MUX_LOG2;
    col = address & (MUX - 1);
    spare = spare_row_of(row);
    tgt_count = 1;
    tgt_row[0] = row;
    tgt_col[0] = col;
    if (spare != NONE) begin
      // The spare row's decoder takes the access: a main-array decoder fault is bypassed.
      tgt_row[0] = ROWS + spare;
    end else begin
      af = NONE;
      for (f = num_faults - 1; f >= 0; f = f - 1)
      if (f_class[f] >= FC_AF_NONE && f_class[f] <= FC_AF_MULTI && f_a0[f] == address) af = f;
      if (af != NONE) begin
        case (f_class[af])
          FC_AF_NONE: tgt_count = 0;
          FC_AF_OTHER: begin
            tgt_row[0] = f_a1[af] >> MUX_LOG2;
            tgt_col[0] = f_a1[af] & (MUX - 1);
          end
          default: begin  // FC_AF_MULTI
            tgt_count  = 2;
            tgt_row[1] = f_a1[af] >> MUX_LOG2;
            tgt_col[1] = f_a1[af] & (MUX - 1);
          end
        endcase
      end
    end
  endtask

  // ---------------------------------------------------------------- cell operations
  function automatic bit at_cell(input int f, input int prow, input int bl);
    return f_a0[f] == prow && f_a1[f] == bl;
  endfunction

  task automatic set_cell(input int prow, input int bl, input logic value);
    cells[prow][bl] = (stuck_mask[prow][bl] === 1'b1) ? stuck_value[prow][bl] : value;
  endtask

  task automatic cell_write(input int prow, input int bl, input logic value);
    logic old;
    logic next;
    int   f;
    old  = cells[prow][bl];
    next = value;
    if (cell_fault_row[prow]) begin
      for (f = 0; f < num_faults; f = f + 1) begin
        if (at_cell(f, prow, bl)) begin
          case (f_class[f])
            FC_TF:   if (value === f_value[f][0] && old === !f_value[f][0]) next = old;
            FC_WDF:  if (value === old) next = !old;
            FC_DRF:  f_last_write[f] = cycle;
            default: ;
          endcase
        end
      end
    end
    set_cell(prow, bl, next);
  endtask

  task automatic cell_read(input int prow, input int bl, output logic value);
    logic held;
    logic result;
    int   f;
    held   = cells[prow][bl];
    result = held;
    if (cell_fault_row[prow]) begin
      for (f = 0; f < num_faults; f = f + 1) begin
        if (at_cell(f, prow, bl)) begin
          case (f_class[f])
            FC_DRF: begin
              if (cycle - f_last_write[f] >= f_param[f] && held === !f_value[f][0]) begin
                held   = f_value[f][0];
                result = held;
              end
            end
            FC_SOF:  result = sense_latch[io_of(bl)];
            FC_RDF: begin
              held   = !held;
              result = held;
            end
            FC_DRDF: begin
              result = held;
              held   = !held;
            end
            FC_IRF:  result = !held;
            default: ;
          endcase
        end
      end
    end
    set_cell(prow, bl, held);
    value = result;
  endtask

  // Coupling: the aggressors' values before an operation.
  task automatic snapshot_aggressors();
    int f;
    for (f = 0; f < num_faults; f = f + 1)
      if (is_coupling(f_class[f])) f_aggr_before[f] = cells[f_a0[f]][f_a1[f]];
  endtask

  // Coupling effects after the operation completes, in descriptor order.
  task automatic apply_couplings();
    int   f;
    logic aggr;
    logic trigger;
    for (f = 0; f < num_faults; f = f + 1) begin
      if (is_coupling(f_class[f])) begin
        aggr = cells[f_a0[f]][f_a1[f]];
        trigger = f_value[f][0];
        case (f_class[f])
          FC_CFIN:
          if (aggr !== f_aggr_before[f] && aggr === trigger)
            set_cell(f_a2[f], f_a3[f], !cells[f_a2[f]][f_a3[f]]);
          FC_CFID:
          if (aggr !== f_aggr_before[f] && aggr === trigger)
            set_cell(f_a2[f], f_a3[f], f_value[f][1]);
          default:  // FC_CFST
          if (aggr === trigger) set_cell(f_a2[f], f_a3[f], f_value[f][1]);
        endcase
      end
    end
  endtask

  // ---------------------------------------------------------------- one operation
  task automatic do_write(input int address, input logic [WIDTH-1:0] data,
                          input logic [WIDTH-1:0] mask);
    int t;
    int i;
    resolve(address);
    for (t = 0; t < tgt_count; t = t + 1) begin
      for (i = 0; i < WIDTH; i = i + 1) begin
        if (mask[i] === 1'b1) cell_write(tgt_row[t], steer_bl(i, tgt_col[t]), data[i]);
        else if (mask[i] !== 1'b0) set_cell(tgt_row[t], steer_bl(i, tgt_col[t]), 1'bx);
      end
    end
  endtask

  task automatic do_read(input int address, output logic [WIDTH-1:0] data);
    int t;
    int i;
    logic value;
    logic [WIDTH-1:0] word;
    resolve(address);
    word = '1;  // no cell reached: precharged bit lines read as ones
    for (t = 0; t < tgt_count; t = t + 1) begin
      for (i = 0; i < WIDTH; i = i + 1) begin
        cell_read(tgt_row[t], steer_bl(i, tgt_col[t]), value);
        word[i] = (t == 0) ? value : (word[i] & value);
      end
    end
    // The sense latch of each IO the read used holds the bit it returned.
    for (i = 0; i < WIDTH; i = i + 1) sense_latch[io_of(steer_bl(i, 0))] = word[i];
    if (address == xz_addr) begin
      word[0] = 1'bx;
      if (WIDTH > 1) word[1] = 1'bz;
    end
    data = word;
  endtask

  // ---------------------------------------------------------------- the port
  bit inputs_known_seen = 1'b0;  // ce was 0 or 1 once: X on the request after that is an error
  logic read_now;
  logic [WIDTH-1:0] read_word;
  logic stage_valid = 1'b0;  // READ_LAT 2: read data of the previous edge
  logic [WIDTH-1:0] stage_data;

  initial rdata = 'x;

  always @(posedge clk) begin : port
    cycle = cycle + 1;
    read_now = 1'b0;
    read_word = 'x;
    if (ce === 1'b0) begin
      inputs_known_seen = 1'b1;
    end else if (ce === 1'b1) begin
      inputs_known_seen = 1'b1;
      if ($isunknown(we) || $isunknown(addr)) begin
        $error("alb_tb_sram %0d: unknown we or addr with ce at cycle %0d", INDEX, cycle);
        read_now = (we !== 1'b1);
      end else begin
        if ($isunknown(rep_row_en) || $isunknown(rep_io_en))
          $error("alb_tb_sram %0d: unknown repair port at cycle %0d", INDEX, cycle);
        snapshot_aggressors();
        if (we) begin
          do_write(addr, wdata, wmask);
        end else begin
          do_read(addr, read_word);
          read_now = 1'b1;
        end
        apply_couplings();
      end
    end else if (inputs_known_seen) begin
      $error("alb_tb_sram %0d: unknown ce at cycle %0d", INDEX, cycle);
    end
    // Read data for the READ_LAT-th edge after the request; held until the next read.
    if (READ_LAT == 1) begin
      if (read_now) rdata <= read_word;
      else if (strict_rdata) rdata <= 'x;
    end else begin
      stage_valid <= read_now;
      stage_data  <= read_word;
      if (stage_valid) rdata <= stage_data;
      else if (strict_rdata || read_now) rdata <= 'x;
    end
  end

  // ---------------------------------------------------------------- loading
  function automatic bit is_space(input logic [7:0] c);
    return c == " " || c == "\t" || c == "\n" || c == "\r";
  endfunction

  // Splits a line into whitespace-separated tokens (at most 8 kept).
  int tok_count;
  string tok[8];

  task automatic split(input string line);
    int i;
    int start;
    tok_count = 0;
    start = NONE;
    for (i = 0; i <= line.len(); i = i + 1) begin
      if (i == line.len() || is_space(line[i])) begin
        if (start != NONE) begin
          if (tok_count < 8) tok[tok_count] = line.substr(start, i - 1);
          tok_count = tok_count + 1;
          start = NONE;
        end
      end else if (start == NONE) begin
        start = i;
      end
    end
  endtask

  function automatic bit is_decimal(input string text);
    int i;
    bit ok;
    ok = text.len() > 0;
    for (i = 0; i < text.len(); i = i + 1) if (text[i] < "0" || text[i] > "9") ok = 1'b0;
    return ok;
  endfunction

  task automatic read_init(input string path);
    int fd;
    int row;
    int line_no;
    int i;
    int n;
    string line;
    string text;
    logic [7:0] c;
    logic [3:0] nibble;
    logic [4*HEX_DIGITS-1:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "alb_tb_sram %0d: cannot open init file %0s", INDEX, path);
    row = 0;
    line_no = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      n = $fgets(line, fd);
      line_no = line_no + 1;
      split(line);
      if (tok_count > 1) $fatal(1, "%0s:%0d: one hex word per line", path, line_no);
      if (tok_count == 1) begin
        text = tok[0];
        if (text.len() > HEX_DIGITS)
          $fatal(1, "%0s:%0d: more than %0d hex digits", path, line_no, HEX_DIGITS);
        if (row >= PROWS) $fatal(1, "%0s:%0d: more than %0d rows", path, line_no, PROWS);
        value = '0;
        for (i = 0; i < text.len(); i = i + 1) begin
          c = text[i];
          if (c >= "0" && c <= "9") nibble = 4'(c - "0");
          else if (c >= "a" && c <= "f") nibble = 4'(c - "a" + 10);
          else if (c >= "A" && c <= "F") nibble = 4'(c - "A" + 10);
          else if (c == "x" || c == "X") nibble = 4'bxxxx;
          else $fatal(1, "%0s:%0d: not a hex digit: %0s", path, line_no, text);
          value = {value[4*HEX_DIGITS-5:0], nibble};
        end
        if ((value >> BL) !== '0)
          $fatal(1, "%0s:%0d: bits past bit line %0d", path, line_no, BL - 1);
        cells[row] = value[BL-1:0];
        row = row + 1;
      end
    end
    $fclose(fd);
    if (row != PROWS) $fatal(1, "%0s: %0d rows, want %0d", path, row, PROWS);
  endtask

  task automatic check_cell(input string where, input int prow, input int bl);
    if (prow < 0 || prow >= PROWS || bl < 0 || bl >= BL)
      $fatal(1, "%0s: cell {%0d, %0d} outside %0d x %0d", where, prow, bl, PROWS, BL);
  endtask

  task automatic read_faults(input string path);
    int fd;
    int line_no;
    int n;
    int i;
    int cls;
    int args[6];
    string line;
    string where;
    string number;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "alb_tb_sram %0d: cannot open fault file %0s", INDEX, path);
    line_no = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      n = $fgets(line, fd);
      line_no = line_no + 1;
      where = $sformatf("%0s:%0d", path, line_no);
      split(line);
      if (tok_count != 0) begin
        if (tok_count != 7) $fatal(1, "%0s: want CLASS A0 A1 A2 A3 VALUE PARAM", where);
        cls = class_code(tok[0]);
        if (cls == NONE) $fatal(1, "%0s: unknown fault class %0s", where, tok[0]);
        for (i = 0; i < 6; i = i + 1) begin
          number = tok[i+1];  // through a plain string: Icarus crashes on tok[i+1] as an argument
          if (!is_decimal(number)) $fatal(1, "%0s: not a decimal number: %0s", where, number);
          args[i] = number.atoi();
        end
        if (num_faults >= MAX_FAULTS) $fatal(1, "%0s: more than %0d faults", where, MAX_FAULTS);
        f_class[num_faults] = cls;
        f_a0[num_faults] = args[0];
        f_a1[num_faults] = args[1];
        f_a2[num_faults] = args[2];
        f_a3[num_faults] = args[3];
        f_value[num_faults] = args[4];
        f_param[num_faults] = args[5];
        f_last_write[num_faults] = cycle;  // the load counts as the cells' last write
        case (cls)
          FC_AF_NONE, FC_AF_OTHER, FC_AF_MULTI: begin
            if (args[0] >= WORDS || (cls != FC_AF_NONE && args[1] >= WORDS))
              $fatal(1, "%0s: address past %0d words", where, WORDS);
          end
          FC_ROW:  if (args[0] >= PROWS) $fatal(1, "%0s: row past %0d rows", where, PROWS);
          FC_IO:   if (args[0] >= PIOS) $fatal(1, "%0s: IO past %0d IOs", where, PIOS);
          FC_CFIN, FC_CFID, FC_CFST: begin
            check_cell(where, args[0], args[1]);
            check_cell(where, args[2], args[3]);
            if (args[0] == args[2] && args[1] == args[3])
              $fatal(1, "%0s: aggressor and victim are one cell", where);
          end
          default: check_cell(where, args[0], args[1]);
        endcase
        if ((cls == FC_CFIN && args[4] > 1) || (cls != FC_CFIN && args[4] > 3) ||
            ((cls == FC_SA || cls == FC_TF || cls == FC_DRF || cls == FC_ROW || cls == FC_IO)
             && args[4] > 1))
          $fatal(1, "%0s: VALUE %0d out of range", where, args[4]);
        num_faults = num_faults + 1;
      end
    end
    $fclose(fd);
  endtask

  // Stuck masks, the defect map and the per-row flags from the fault table.
  task automatic build_fault_maps();
    int f;
    int r;
    int x;
    int i;
    int row;
    for (r = 0; r < PROWS; r = r + 1) begin
      stuck_mask[r] = '0;
      stuck_value[r] = '0;
      defect[r] = '0;
      cell_fault_row[r] = 1'b0;
    end
    for (f = 0; f < num_faults; f = f + 1) begin
      case (f_class[f])
        FC_SA: begin
          stuck_mask[f_a0[f]][f_a1[f]] = 1'b1;
          stuck_value[f_a0[f]][f_a1[f]] = f_value[f][0];
          defect[f_a0[f]][f_a1[f]] = 1'b1;
        end
        FC_ROW: begin
          stuck_mask[f_a0[f]] = '1;
          stuck_value[f_a0[f]] = {BL{f_value[f][0]}};
          defect[f_a0[f]] = '1;
        end
        FC_IO: begin
          for (r = 0; r < PROWS; r = r + 1) begin
            for (x = 0; x < MUX; x = x + 1) begin
              stuck_mask[r][bl_of(f_a0[f], x)] = 1'b1;
              stuck_value[r][bl_of(f_a0[f], x)] = f_value[f][0];
              defect[r][bl_of(f_a0[f], x)] = 1'b1;
            end
          end
        end
        FC_CFIN, FC_CFID, FC_CFST: begin
          // The victim is the defective cell: once it is steered away the aggressor disturbs
          // an unused cell.
          defect[f_a2[f]][f_a3[f]] = 1'b1;
        end
        FC_AF_NONE, FC_AF_OTHER, FC_AF_MULTI: begin
          // The faulty address's cells: steering its row bypasses the faulty decode.
          row = f_a0[f] >> MUX_LOG2;
          for (i = 0; i < WIDTH; i = i + 1) defect[row][i*MUX+(f_a0[f]&(MUX-1))] = 1'b1;
        end
        default: begin  // the other cell classes
          cell_fault_row[f_a0[f]]  = 1'b1;
          defect[f_a0[f]][f_a1[f]] = 1'b1;
        end
      endcase
    end
    for (r = 0; r < PROWS; r = r + 1)
      cells[r] = (cells[r] & ~stuck_mask[r]) | (stuck_value[r] & stuck_mask[r]);
  endtask

  // Loads the named files ("" keeps the content, or loads no faults); the sense latches stay.
  task automatic do_load(input string init_path, input string fault_path);
    if (init_path != "") read_init(init_path);
    num_faults = 0;
    if (fault_path != "") read_faults(fault_path);
    build_fault_maps();
  endtask

  // The same from a bench, in zero time. The loading runs in one process of the model, so the
  // simulator that inlines every task (Verilator) does not copy it into each call site.
  string pending_init;
  string pending_faults;
  bit load_pending = 1'b0;

  task automatic load_files(input string init_path, input string fault_path);
    pending_init   = init_path;
    pending_faults = fault_path;
    load_pending   = 1'b1;
    wait (!load_pending);
  endtask

  initial begin : loader
    forever begin
      wait (load_pending);
      do_load(pending_init, pending_faults);
      load_pending = 1'b0;
    end
  end

  // Loads the files the plusargs name.
  task automatic load();
    string init_path;
    string fault_path;
    init_path  = "";
    fault_path = "";
    void'($value$plusargs({key("init"), "%s"}, init_path));
    void'($value$plusargs({key("faults"), "%s"}, fault_path));
    load_files(init_path, fault_path);
  endtask

  initial begin : start
    int strict;
    strict = 0;
    void'($value$plusargs({key("strict_rdata"), "%d"}, strict));
    strict_rdata = (strict != 0);
    void'($value$plusargs({key("xz_addr"), "%d"}, xz_addr));
    load();
  end

  // ---------------------------------------------------------------- queries and the dump
  // True when every defective main-array cell is steered, by the repair port as it is now, to a
  // spare cell that is not defective itself.
  function automatic bit steering_ok();
    int r;
    int bl;
    int spare;
    int c;
    int prow;
    int pbl;
    bit ok;
    ok = 1'b1;
    for (r = 0; r < ROWS; r = r + 1) begin
      if (defect[r][MAIN_BL-1:0] != '0) begin
        spare = spare_row_of(r);
        for (bl = 0; bl < MAIN_BL; bl = bl + 1) begin
          if (defect[r][bl]) begin
            c = spare_io_of(bl >> MUX_LOG2);
            prow = (spare == NONE) ? r : ROWS + spare;
            pbl = (c == NONE) ? bl : MAIN_BL + c * MUX + (bl & (MUX - 1));
            if ((spare == NONE && c == NONE) || defect[prow][pbl]) ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  task automatic dump(input string path);
    int fd;
    int r;
    logic [4*HEX_DIGITS-1:0] value;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "alb_tb_sram %0d: cannot write %0s", INDEX, path);
    for (r = 0; r < PROWS; r = r + 1) begin
      value = '0;
      value[BL-1:0] = cells[r];
      $fwrite(fd, "%h\n", value);
    end
    $fclose(fd);
  endtask

  final begin : dump_at_finish
    string path;
    path = "";
    if ($value$plusargs({key("dump"), "%s"}, path)) dump(path);
  end

endmodule
