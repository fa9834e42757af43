// Testbench shared state and helpers

package gna_tb_pkg;

  import gna_pkg::AddrWidth;
  import gna_pkg::BeatWidth;
  import gna_pkg::BeatBytes;

  typedef bit [BeatWidth-1:0] tb_beat_t;
  typedef bit [BeatBytes-1:0] tb_strb_t;

  // Past this many errors the run ends at once
  localparam int unsigned ErrorLimit = 20;

  // Mismatches printed by one memory compare
  localparam int unsigned MismatchPrintLimit = 20;

  int unsigned error_count = 0;
  string first_error = "";
  bit finished = 1'b0;

  // Record one failure
  function automatic void tb_error(string message);
    error_count++;
    if (error_count == 1) first_error = message;
    $display("TB ERROR %s", message);
    if (error_count >= ErrorLimit) begin
      $display("TB stopping after %0d errors", error_count);
      tb_finish();
    end
  endfunction

  // Print the verdict and end the run
  function automatic void tb_finish();
    if (finished) return;
    finished = 1'b1;
    if (error_count == 0) begin
      $display("TB PASS");
      $finish;
    end else begin
      $display("TB FAIL %s", first_error);
      $fatal(1, "testbench failed with %0d errors", error_count);
    end
  endfunction

  // Split a line into words, dropping a trailing comment
  function automatic void split_words(input string text, ref string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= text.len(); i++) begin
      byte character;
      character = (i < text.len()) ? text.getc(i) : 8'h20;
      if (character == "#") character = 8'h00;
      if (character == " " || character == "\t" || character == "\n" || character == 8'h0D ||
          character == 8'h00) begin
        if (start >= 0) words.push_back(text.substr(start, i - 1));
        start = -1;
        if (character == 8'h00) return;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  // Parse an unsigned hex word, with or without a 0x prefix
  function automatic bit parse_hex(input string word, output logic [63:0] value);
    string digits;
    int count;
    value  = '0;
    digits = word;
    if (digits.len() > 2) begin
      if (digits.substr(0, 1) == "0x" || digits.substr(0, 1) == "0X")
        digits = digits.substr(2, digits.len() - 1);
    end
    if (digits.len() == 0 || digits.len() > 16) return 1'b0;
    for (int i = 0; i < digits.len(); i++) begin
      byte character;
      character = digits.getc(i);
      if (!((character >= "0" && character <= "9") || (character >= "a" && character <= "f") ||
            (character >= "A" && character <= "F")))
        return 1'b0;
    end
    count = $sscanf(digits, "%h", value);
    return count == 1;
  endfunction

  // Parse an unsigned decimal word
  function automatic bit parse_decimal(input string word, output logic [63:0] value);
    value = '0;
    if (word.len() == 0 || word.len() > 19) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      byte character;
      character = word.getc(i);
      if (character < "0" || character > "9") return 1'b0;
      value = value * 10 + 64'(character - "0");
    end
    return 1'b1;
  endfunction

  // Join a path to the folder of the script unless it is absolute
  function automatic string join_path(string folder, string path);
    if (path.len() > 0 && path.getc(0) == "/") return path;
    if (folder.len() == 0) return path;
    return {folder, "/", path};
  endfunction

  // Folder part of a path, empty for a bare file name
  function automatic string folder_of(string path);
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path.getc(i) == "/") return (i == 0) ? "/" : path.substr(0, i - 1);
    end
    return "";
  endfunction

  // The helper classes live in this package so that every unit shares one type.
  /* verilator lint_off DECLFILENAME */

  // xorshift64 generator, identical in every simulator for one seed
  class gna_tb_random;
    longint unsigned state;

    function new(longint unsigned seed = 1);
      reseed(seed);
    endfunction

    function void reseed(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    // True with the given chance in percent
    function bit chance(int unsigned percent);
      if (percent == 0) return 1'b0;
      return (next() % 100) < percent;
    endfunction

    // Uniform in [low, high]
    function int unsigned between(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + next() % (high - low + 1);
    endfunction
  endclass

  function automatic bit read_line(input int handle, output string text);
    return $fgets(text, handle) > 0;
  endfunction

  // Join a command's words for the log
  function automatic string join_words(ref string words[$]);
    string text;
    text = words[0];
    for (int i = 1; i < words.size(); i++) text = {text, " ", words[i]};
    return text;
  endfunction

  // Read a whole script before it runs
  function automatic bit read_script(input string path, ref string lines[$]);
    int handle;
    string text;
    handle = $fopen(path, "r");
    if (handle == 0) return 1'b0;
    while (read_line(handle, text)) lines.push_back(text);
    $fclose(handle);
    return 1'b1;
  endfunction

  function automatic void report_byte(logic [63:0] address, int position, byte expected, byte seen);
    $display("TB MISMATCH address 0x%010h byte %0d expected 0x%02h seen 0x%02h", address, position,
             expected, seen);
  endfunction

  function automatic void report_extra(logic [63:0] address);
    $display("TB MISMATCH address 0x%010h written but not in the expected image", address);
  endfunction

  // Sparse memory of 64-byte beats, keyed by the beat index
  class gna_tb_memory;
    tb_beat_t beats[longint unsigned];
    bit written[longint unsigned];

    function tb_beat_t read_beat(longint unsigned index);
      if (beats.exists(index)) return beats[index];
      return '0;
    endfunction

    // Apply a beat from the bus under its strobes
    function void write_beat(longint unsigned index, tb_beat_t data, tb_strb_t strobes);
      tb_beat_t merged;
      if (strobes == '0) return;
      merged = read_beat(index);
      for (int i = 0; i < BeatBytes; i++) begin
        if (strobes[i]) merged[8*i+:8] = data[8*i+:8];
      end
      beats[index]   = merged;
      written[index] = 1'b1;
    endfunction

    // Parse one image line into address, data and mask
    static function bit parse_line(ref string words[$], input bit mask_allowed,
                                   output logic [63:0] address, output tb_beat_t data,
                                   output logic [63:0] mask);
      logic [BeatWidth-1:0] value;
      int count;
      address = '0;
      data = '0;
      mask = '1;
      if (words.size() < 2 || words.size() > (mask_allowed ? 3 : 2)) return 1'b0;
      if (!parse_hex(words[0], address)) return 1'b0;
      if (address[5:0] != 0 || address >= (64'd1 << AddrWidth)) return 1'b0;
      if (words[1].len() == 0 || words[1].len() > 2 * BeatBytes) return 1'b0;
      value = '0;
      count = $sscanf(words[1], "%h", value);
      if (count != 1 || $isunknown(value)) return 1'b0;
      data = value;
      if (words.size() == 3 && !parse_hex(words[2], mask)) return 1'b0;
      return 1'b1;
    endfunction

    // Load an image over the current contents, returning the beat count or -1
    function int load(string path);
      int handle;
      int line_number;
      int loaded;
      string text;
      handle = $fopen(path, "r");
      if (handle == 0) begin
        tb_error($sformatf("cannot open memory image %s", path));
        return -1;
      end
      line_number = 0;
      loaded = 0;
      forever begin
        logic [63:0] address;
        logic [63:0] mask;
        tb_beat_t data;
        string words[$];
        if (!read_line(handle, text)) break;
        line_number++;
        split_words(text, words);
        if (words.size() == 0) continue;
        if (!parse_line(words, 1'b0, address, data, mask) || mask != '1) begin
          tb_error($sformatf("%s:%0d: bad image line", path, line_number));
          $fclose(handle);
          return -1;
        end
        beats[address>>6] = data;
        loaded++;
      end
      $fclose(handle);
      return loaded;
    endfunction

    // Compare with an expected image, returning the mismatch count or -1
    function int compare(string path);
      int handle;
      int line_number;
      int mismatches;
      string text;
      bit expected[longint unsigned];
      handle = $fopen(path, "r");
      if (handle == 0) begin
        tb_error($sformatf("cannot open expected image %s", path));
        return -1;
      end
      line_number = 0;
      mismatches  = 0;
      forever begin
        logic [63:0] address;
        logic [63:0] mask;
        tb_beat_t data;
        tb_beat_t seen;
        string words[$];
        if (!read_line(handle, text)) break;
        line_number++;
        split_words(text, words);
        if (words.size() == 0) continue;
        if (!parse_line(words, 1'b1, address, data, mask)) begin
          tb_error($sformatf("%s:%0d: bad image line", path, line_number));
          $fclose(handle);
          return -1;
        end
        expected[address>>6] = 1'b1;
        seen = read_beat(address >> 6);
        if (seen == data && mask == '1) continue;
        for (int i = 0; i < BeatBytes; i++) begin
          if (mask[i] && seen[8*i+:8] != data[8*i+:8]) begin
            mismatches++;
            if (mismatches <= MismatchPrintLimit)
              report_byte(address, i, data[8*i+:8], seen[8*i+:8]);
          end
        end
      end
      $fclose(handle);

      // Flag writes outside the expected image
      foreach (written[index]) begin
        if (!expected.exists(index)) begin
          mismatches++;
          if (mismatches <= MismatchPrintLimit) report_extra(index << 6);
        end
      end
      return mismatches;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
