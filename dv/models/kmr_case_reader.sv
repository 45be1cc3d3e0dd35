`include "kmr_defs.vh"

class kmr_case_reader;

  typedef enum int {
    LOAD,
    STORE,
    EVICT,
    STALL_SNOOP
  } op_e;

  typedef struct {
    int delay;
    longint at;
    int socket;
    int cluster;
    int core;
    op_e op;
    bit [`KMR_LINE_W-1:0] line;
    string name;
    int source_line;
  } command_t;

  // the A lines share one snoop filter set of one slice
  static int alias_slice = 1;
  static int alias_set = 'h2a5;
  static int alias_home = 2;
  static int alias_limit = 64;

  string path;
  command_t commands[$];
  string expect_text;

  function new();
    path = "";
    expect_text = "";
  endfunction

  // line construction
  static function bit [`KMR_SLICE_W-1:0] slice_of(bit [`KMR_LINE_W-1:0] line);
    return `KMR_SLICE_OF(line);
  endfunction

  // Set bits 1:0, which enter neither the snoop filter nor the directory hash, so that the line
  // falls into the given slice.
  static function bit [`KMR_LINE_W-1:0] with_slice(bit [`KMR_LINE_W-1:0] line, int slice);
    bit [`KMR_SLICE_W-1:0] current;
    line[1:0] = 2'b00;
    current   = `KMR_SLICE_OF(line);
    line[1:0] = current ^ slice[`KMR_SLICE_W-1:0];
    return line;
  endfunction

  static function bit [63:0] mix(bit [63:0] value);
    value = value + 64'h9e37_79b9_7f4a_7c15;
    value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
    return value ^ (value >> 31);
  endfunction

  // Where both set hashes end low enough, the tag steps above them and the lines also share one
  // directory set, so that a reduced configuration evicts directory ways as well.
  static function bit [`KMR_LINE_W-1:0] alias_line(int index);
    localparam int SF_LOW = `KMR_SF_SET_W + 2;
    localparam int SF_TOP = 3 * `KMR_SF_SET_W + 2;
    localparam int DIR_TOP = 3 * `KMR_DIR_SET_W + 2;
    localparam int BOTH_TOP = SF_TOP > DIR_TOP ? SF_TOP : DIR_TOP;
    bit [`KMR_LINE_W-1:0] line = '0;
    bit [`KMR_SF_SET_W-1:0] set = alias_set[`KMR_SF_SET_W-1:0];
    bit [63:0] tag = 64'h5a00 + 64'(index) * 64'hb3;
    if (BOTH_TOP + 12 <= 38) begin
      for (int bit_index = BOTH_TOP; bit_index <= 37; bit_index++) begin
        line[bit_index] = tag[bit_index-BOTH_TOP];
      end
      line[SF_LOW-1:2] = set;
    end else begin
      line[37:SF_LOW]  = tag[37-SF_LOW:0];
      line[SF_LOW-1:2] = set ^ `KMR_SF_SET_OF(line);
    end
    line[`KMR_LINE_HOME] = alias_home[1:0];
    return with_slice(line, alias_slice);
  endfunction

  static function bit [`KMR_LINE_W-1:0] home_line(int socket, int index);
    bit [63:0] hash = mix(64'h4b4d_5200_0000_0000 | (64'(socket) << 32) | 64'(index));
    bit [`KMR_LINE_W-1:0] line = hash[`KMR_LINE_W-1:0];
    line[`KMR_LINE_HOME] = socket[1:0];
    return line;
  endfunction

  // hot line i is homed at socket i mod 4 and falls into slice (i / 4) mod 4
  static function bit [`KMR_LINE_W-1:0] hot_line(int index);
    bit [`KMR_LINE_W-1:0] line = home_line(index % `KMR_SOCKETS, 1000 + index);
    return with_slice(line, (index / `KMR_SOCKETS) % `KMR_SLICES);
  endfunction

  static function void hot_pool(output bit [`KMR_LINE_W-1:0] lines[$], input int count = 64);
    lines.delete();
    for (int index = 0; index < count; index++) lines.push_back(hot_line(index));
  endfunction

  static function void alias_pool(output bit [`KMR_LINE_W-1:0] lines[$], input int count = 20);
    lines.delete();
    for (int index = 0; index < count; index++) lines.push_back(alias_line(index));
  endfunction

  static function bit [`KMR_LINE_W-1:0] named_line(string name);
    bit [63:0] hash = 64'hcbf2_9ce4_8422_2325;
    for (int index = 0; index < name.len(); index++) begin
      hash = (hash ^ 64'(name.getc(index))) * 64'h100_0000_01b3;
    end
    hash = mix(hash);
    return hash[`KMR_LINE_W-1:0];
  endfunction

  static function bit is_number(string text, int from);
    if (from >= text.len()) return 1'b0;
    for (int index = from; index < text.len(); index++) begin
      if (text.getc(index) < "0" || text.getc(index) > "9") return 1'b0;
    end
    return 1'b1;
  endfunction

  // Symbolic names: Hs is line 0 homed at socket s, Hs_k line k homed there, An the n-th line of the
  // alias set, 0x... a literal line address, and any other word a fixed line hashed from the word.
  static function bit line_of(string name, output bit [`KMR_LINE_W-1:0] line);
    int first;
    int second;
    int underscore;
    line = '0;
    if (name.len() > 2 && name.substr(0, 1) == "0x") begin
      longint value;
      if ($sscanf(name.substr(2, name.len() - 1), "%h", value) != 1) return 1'b0;
      line = value[`KMR_LINE_W-1:0];
      return 1'b1;
    end
    if (name.getc(0) == "A" && is_number(name, 1)) begin
      first = name.substr(1, name.len() - 1).atoi();
      if (first >= alias_limit) return 1'b0;
      line = alias_line(first);
      return 1'b1;
    end
    if (name.getc(0) == "H" && name.len() >= 2) begin
      underscore = -1;
      for (int index = 1; index < name.len(); index++) begin
        if (name.getc(index) == "_") underscore = index;
      end
      if (underscore < 0 && is_number(name, 1)) begin
        first = name.substr(1, name.len() - 1).atoi();
        if (first >= `KMR_SOCKETS) return 1'b0;
        line = home_line(first, 0);
        return 1'b1;
      end
      if (underscore > 1 && is_number(
              name.substr(1, underscore - 1), 0
          ) && is_number(
              name, underscore + 1
          )) begin
        first  = name.substr(1, underscore - 1).atoi();
        second = name.substr(underscore + 1, name.len() - 1).atoi();
        if (first >= `KMR_SOCKETS) return 1'b0;
        line = home_line(first, second);
        return 1'b1;
      end
    end
    line = named_line(name);
    return 1'b1;
  endfunction

  static function string trim(string text);
    int first = 0;
    int last = text.len() - 1;
    while (first <= last && (text.getc(first) == " " || text.getc(first) == "\t")) first++;
    while (last >= first && (text.getc(
        last
    ) == " " || text.getc(
        last
    ) == "\t" || text.getc(
        last
    ) == "\n" || text.getc(
        last
    ) == "\r"))
    last--;
    return first > last ? "" : text.substr(first, last);
  endfunction

  static function void split(string text, output string fields[$]);
    string field = "";
    fields.delete();
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text.getc(index) == " " || text.getc(index) == "\t") begin
        if (field.len() != 0) fields.push_back(field);
        field = "";
      end else begin
        field = {field, string'(text.getc(index))};
      end
    end
  endfunction

  function void fail(int source_line, string text);
    $display("TEST FAILED: %s:%0d: %s", path, source_line, text);
    $fatal(1);
  endfunction

  function void read(string file_path);
    int file;
    int source_line = 0;
    int hash;
    string text;
    string fields[$];
    string op_name;
    string line_name;
    command_t command;
    longint at = 0;
    bit expect_seen = 1'b0;

    path = file_path;
    commands.delete();
    expect_text = "";
    file = $fopen(file_path, "r");
    if (file == 0) fail(0, "cannot open the case file");
    while (!$feof(
        file
    )) begin
      text = "";
      if ($fgets(text, file) == 0) break;
      source_line++;
      text = trim(text);
      if (text.len() == 0) continue;

      // comments and the expectation
      if (text.getc(0) == "#") begin
        text = trim(text.substr(1, text.len() - 1));
        if (text.len() >= 7 && text.substr(0, 6) == "expect:") begin
          expect_text = trim(text.substr(7, text.len() - 1));
          expect_seen = 1'b1;
        end
        continue;
      end
      if (expect_seen) fail(source_line, "command after the expect line");
      hash = -1;
      for (int index = 0; index < text.len(); index++) begin
        if (hash < 0 && text.getc(index) == "#") hash = index;
      end
      if (hash > 0) text = trim(text.substr(0, hash - 1));

      // command
      split(text, fields);
      if (fields.size() != 6)
        fail(source_line, $sformatf("expected six fields, found %0d in '%s'", fields.size(), text));
      for (int index = 0; index < 4; index++) begin
        if (!is_number(fields[index], 0))
          fail(source_line, $sformatf("'%s' is not a number", fields[index]));
      end
      command.delay = fields[0].atoi();
      command.socket = fields[1].atoi();
      command.cluster = fields[2].atoi();
      command.core = fields[3].atoi();
      op_name = fields[4];
      line_name = fields[5];
      if (command.delay < 0) fail(source_line, "negative delay");
      if (command.socket < 0 || command.socket >= `KMR_SOCKETS || command.cluster < 0 ||
          command.cluster >= `KMR_CLUSTERS || command.core < 0 || command.core >= `KMR_CORES)
        fail(source_line, $sformatf(
             "no core %0d.%0d.%0d", command.socket, command.cluster, command.core));
      case (op_name)
        "LD": command.op = LOAD;
        "ST": command.op = STORE;
        "EVICT": command.op = EVICT;
        "STALL_SNOOP": command.op = STALL_SNOOP;
        default: fail(source_line, $sformatf("unknown operation '%s'", op_name));
      endcase
      command.name = line_name;
      if (command.op == STALL_SNOOP && line_name == "-") command.line = '0;
      else if (!line_of(line_name, command.line))
        fail(source_line, $sformatf("bad line name '%s'", line_name));
      at += longint'(command.delay);
      command.at = at;
      command.source_line = source_line;
      commands.push_back(command);
    end
    $fclose(file);
    if (!expect_seen) fail(source_line, "no '# expect:' line");
    if (commands.size() == 0) fail(source_line, "no command");
  endfunction

endclass
