// Subgraph fetch unit testbench

module gna_subgraph_fetch_tb;
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
  import gna_subgraph_fetch_tb_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam longint StallCycles = 3000;
  localparam longint TestCycles = 400000;
  localparam int unsigned MinRecordsInFlight = 20;
  // Reads of the fetch quota at reset, and the share of them to keep in flight
  localparam int unsigned FetchQuota = 48;
  localparam int unsigned MinReadsPercent = 85;

  // Degree classes of the frontier vertices
  typedef enum int {
    DegreeZero,
    DegreeOne,
    DegreeBelow,
    DegreeFanout,
    DegreeAbove,
    DegreeSmall,
    DegreeLarge,
    DegreeHuge,
    DegreeDecreasing
  } degree_e;

  typedef struct {
    string       name;
    int unsigned seeds;
    int unsigned hops;
    int unsigned fanout[MaxHops];
    int unsigned frontier[MaxHops];
    int unsigned capacity[MaxHops];
    bit          weights;
    int unsigned vertex_count;
    int unsigned range_permille;
    int unsigned large_percent;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned req_ready_percent;
    int unsigned key_ready_percent;
    int unsigned gap_percent;
    // Stop after this many keys, or never when negative
    int          stop_after;
    // Give an error response on this accepted read, or never when negative
    int          error_read;
    bit          check_records;
    bit          check_reads;
  } test_t;

  typedef struct {
    read_tag_t   tag;
    int unsigned beat;
    longint      line;
    longint      due;
    bit          err;
  } returned_beat_t;

  logic clk;
  logic rst_n;
  logic gate_enable;
  logic dut_clk;

  gna_sg_ctrl_if ctrl_bus ();
  gna_sg_front_if front_bus ();
  gna_rd_if rd_bus ();
  gna_sg_key_if key_bus ();

  // Stop the unit's clock whenever it is idle and nothing arrives, as the top does
  assign gate_enable = !rst_n || !ctrl_bus.fetch_idle || ctrl_bus.start || front_bus.valid
      || rd_bus.rsp_valid;

  gna_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (gate_enable),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );

  gna_subgraph_fetch dut (
      .clk_i (dut_clk),
      .rst_ni(rst_n),
      .ctrl  (ctrl_bus),
      .front (front_bus),
      .rd    (rd_bus),
      .key   (key_bus)
  );

  // Test state
  test_t test;
  batch_config_t cfg;
  addr_t col_base;
  addr_t weight_base;
  bit [31:0] salt;
  front_item_t fronts[$];
  key_item_t expected[$];
  int unsigned expected_total;
  int unsigned keys_seen;
  int bursts_expected[longint unsigned];
  int bursts_seen[longint unsigned];
  longint unsigned vertex_bursts[$][$];
  returned_beat_t pending[$];
  int outstanding[read_tag_t];
  int unsigned reads_accepted;
  bit error_given;
  longint unsigned error_burst;
  bit pow2_only;

  longint cycle;
  longint test_start;
  longint last_key_cycle;
  longint first_key_cycle;
  int errors;
  int tests_run;
  int tests_failed;
  int unsigned max_records;
  int unsigned max_outstanding;
  longint first_read_cycle;
  longint last_read_cycle;
  longint outstanding_sum;

  // Driver state
  bit presenting;
  bit front_taken;
  bit stop_now;
  bit stop_q;
  int unsigned stop_keys;
  int unsigned stop_reads;
  bit running;
  longint error_cycle;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %s cycle %0d: %s", test.name, cycle - test_start, message);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Memory contents
  function automatic bit [31:0] col_value(longint unsigned e);
    bit [31:0] h;
    h = mix(e, salt);
    if ((mix(e, salt ^ 32'h1) % 1000) < test.range_permille) begin
      return test.vertex_count + (h % 32'h8000_0000);
    end
    return h % test.vertex_count;
  endfunction

  function automatic bit [7:0] weight_value(longint unsigned e);
    bit [31:0] h;
    h = mix(e, salt ^ 32'h2);
    return h[7:0];
  endfunction

  function automatic logic [BeatWidth-1:0] line_data(longint unsigned line);
    logic [BeatWidth-1:0] data;
    longint unsigned base;
    base = line << 6;
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      longint unsigned address;
      address = base + b;
      data[8*b+:8] = 8'(mix(address, 32'h5));
      if (address >= col_base && address < col_base + (64'd1 << 34)) begin
        longint unsigned offset;
        bit [31:0] word;
        offset = address - col_base;
        word = col_value(offset >> 2);
        data[8*b+:8] = word[8*(offset%4)+:8];
      end else if (address >= weight_base && address < weight_base + (64'd1 << 32)) begin
        data[8*b+:8] = weight_value(address - weight_base);
      end
    end
    return data;
  endfunction

  function automatic longint unsigned burst_key(int unsigned hop, int unsigned beats,
                                                longint unsigned line);
    return (longint'(hop) << 62) | (longint'(beats) << 58) | line;
  endfunction

  // Runs of consecutive distinct lines, at most four to a burst
  function automatic void add_bursts(int unsigned hop, longint unsigned lines[$],
                                     ref longint unsigned keys[$]);
    int unsigned i;
    i = 0;
    while (i < lines.size()) begin
      int unsigned beats;
      beats = 1;
      while (i + beats < lines.size() && beats < 4 && lines[i+beats] == lines[i] + beats) begin
        beats++;
      end
      keys.push_back(burst_key(hop, beats, lines[i]));
      i += beats;
    end
  endfunction

  function automatic int unsigned pick_fanout();
    int unsigned choices[$] = '{1, 3, 10, 25, 32, 2, 4, 8, 16};
    int unsigned pow2[$] = '{1, 2, 4, 8, 16, 32};
    if (pow2_only) return pow2[$urandom_range(pow2.size()-1)];
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic bit [31:0] pick_degree(int unsigned fanout, bit spread);
    degree_e kind;
    kind = degree_e'($urandom_range(int'(DegreeDecreasing)));
    if (spread && $urandom_range(1)) kind = ($urandom_range(1) != 0) ? DegreeLarge : DegreeHuge;
    case (kind)
      DegreeZero: return 0;
      DegreeOne: return 1;
      DegreeBelow: return (fanout > 1) ? fanout - 1 : 1;
      DegreeFanout: return fanout;
      DegreeAbove: return fanout + 1;
      DegreeSmall: return $urandom_range(3 * fanout, 2);
      DegreeLarge: return $urandom_range(5000, 33);
      DegreeHuge: return $urandom_range(10_000_000, 5001);
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Build the frontier items, the expected keys and the expected reads
  task automatic build_test();
    int unsigned ordinal;
    fronts.delete();
    expected.delete();
    bursts_expected.delete();
    bursts_seen.delete();
    vertex_bursts.delete();
    salt = $urandom();
    col_base = addr_t'(40'h10_0000_0000) + addr_t'({$urandom_range(4095), 2'b00});
    weight_base = addr_t'(40'h80_0000_0000) + addr_t'($urandom_range(4095));
    cfg = '0;
    cfg.hops = hop_t'(test.hops);
    cfg.edge_weight_en = test.weights;
    cfg.vertex_count = GraphCountWidth'(test.vertex_count);
    cfg.col_idx_addr = col_base;
    cfg.edge_weight_addr = weight_base;
    for (int h = 0; h < MaxHops; h++) begin
      cfg.hop[h].fanout = FanoutWidth'(test.fanout[h]);
      cfg.hop[h].sample_seed = $urandom();
      cfg.hop[h].edge_capacity = EdgeCountWidth'(test.capacity[h]);
    end
    ordinal = 0;

    // Seeds
    for (int unsigned i = 0; i < test.seeds; i++) begin
      front_item_t item;
      key_item_t want;
      longint unsigned none[$];
      item = '{
          hop: 0,
          vertex: $urandom_range(test.vertex_count - 1),
          position: i,
          rp_lo: $urandom(),
          rp_hi: $urandom()
      };
      if ($urandom_range(999) < test.range_permille)
        item.vertex = test.vertex_count + $urandom_range(1 << 30);
      fronts.push_back(item);
      want = '{
          has_key: item.vertex < test.vertex_count,
          key: item.vertex[23:0],
          row_last: 1,
          hop: 0,
          weight: 0,
          position: i,
          data_err: (item.vertex < test.vertex_count) ? DataOk : DataRange,
          check_key: item.vertex < test.vertex_count,
          check_weight: 0,
          check_position: 1,
          vertex: ordinal
      };
      expected.push_back(want);
      vertex_bursts.push_back(none);
      ordinal++;
    end

    // Frontier vertices of each hop
    for (int unsigned h = 1; h <= test.hops; h++) begin
      int unsigned fanout;
      int unsigned edge_index;
      fanout = test.fanout[h-1];
      edge_index = 0;
      for (int unsigned i = 0; i < test.frontier[h-1]; i++) begin
        front_item_t item;
        key_item_t want;
        bit [31:0] degree;
        longint unsigned positions[$];
        longint unsigned index_lines[$];
        longint unsigned weight_lines[$];
        longint unsigned keys[$];
        degree = pick_degree(fanout, $urandom_range(99) < test.large_percent);
        item.hop = 2'(h);
        item.vertex = $urandom_range(test.vertex_count - 1);
        item.position = i;
        item.rp_lo = $urandom_range(32'h7FFF_FFFF);
        if (degree == 32'hFFFF_FFFF) begin
          item.rp_hi = item.rp_lo - $urandom_range(1000, 1);
        end else begin
          item.rp_hi = item.rp_lo + degree;
        end
        fronts.push_back(item);
        want = '{
            has_key: 0,
            key: 0,
            row_last: 1,
            hop: 2'(h),
            weight: 0,
            position: 0,
            data_err: DataOk,
            check_key: 0,
            check_weight: 0,
            check_position: 0,
            vertex: ordinal
        };
        if (item.rp_hi < item.rp_lo) begin
          want.data_err = DataRowPtr;
          want.position = item.vertex + 1;
          want.check_position = 1;
          expected.push_back(want);
        end else if (item.rp_hi == item.rp_lo) begin
          expected.push_back(want);
        end else begin
          sample_positions(item.vertex, item.rp_lo, item.rp_hi - item.rp_lo, fanout,
                           cfg.hop[h-1].sample_seed, positions);
          foreach (positions[k]) begin
            bit [31:0] value;
            longint unsigned index_line;
            longint unsigned weight_line;
            value = col_value(positions[k]);
            want.has_key = value < test.vertex_count;
            want.key = value[23:0];
            want.check_key = 1;
            want.row_last = (k == positions.size() - 1);
            want.weight = test.weights ? weight_value(positions[k]) : 8'd0;
            want.check_weight = 1;
            want.position = positions[k][31:0];
            want.check_position = 1;
            if (!want.has_key) want.data_err = DataRange;
            else if (edge_index >= test.capacity[h-1]) want.data_err = DataEdgeCap;
            else want.data_err = DataOk;
            edge_index++;
            expected.push_back(want);
            index_line  = (longint'(col_base) + 4 * positions[k]) >> 6;
            weight_line = (longint'(weight_base) + positions[k]) >> 6;
            if (index_lines.size() == 0 || index_lines[$] != index_line)
              index_lines.push_back(index_line);
            if (weight_lines.size() == 0 || weight_lines[$] != weight_line)
              weight_lines.push_back(weight_line);
          end
          add_bursts(h, index_lines, keys);
          if (test.weights) add_bursts(h, weight_lines, keys);
          foreach (keys[k]) bursts_expected[keys[k]]++;
        end
        vertex_bursts.push_back(keys);
        ordinal++;
      end
    end
    expected_total = expected.size();
  endtask

  function automatic string item_text(bit has_key, bit [23:0] key, bit row_last, bit [1:0] hop,
                                      bit [7:0] weight, bit [31:0] position, data_err_e data_err);
    return $sformatf(
        "has_key %0d key %06h last %0d hop %0d weight %02h position %08h err %s",
        has_key,
        key,
        row_last,
        hop,
        weight,
        position,
        data_err.name()
    );
  endfunction

  // Check each key item, each read request and the stop rules at the clock edge
  always @(posedge clk) begin
    cycle  <= cycle + 1;
    stop_q <= rst_n && ctrl_bus.stop;
    if (rst_n) begin
      if (front_bus.valid && front_bus.ready) front_taken = 1;

      // The table drops a key and the memory interface a request taken in the
      // first cycle of a stop
      if (key_bus.valid && key_bus.ready && !ctrl_bus.stop) begin
        if (expected.size() == 0) begin
          fail($sformatf(
               "key item with none expected: %s",
               item_text(
                   key_bus.has_key,
                   key_bus.key,
                   key_bus.row_last,
                   key_bus.hop,
                   key_bus.weight,
                   key_bus.position,
                   key_bus.data_err
               )
               ));
        end else begin
          key_item_t want;
          want = expected.pop_front();
          if (key_bus.has_key !== want.has_key || key_bus.row_last !== want.row_last
              || key_bus.hop !== want.hop || key_bus.data_err !== want.data_err
              || (want.check_key && key_bus.key !== want.key)
              || (want.check_weight && key_bus.weight !== want.weight)
              || (want.check_position && key_bus.position !== want.position)) begin
            fail($sformatf(
                 "key %0d of vertex %0d: got %s, expected %s",
                 keys_seen,
                 want.vertex,
                 item_text(
                     key_bus.has_key,
                     key_bus.key,
                     key_bus.row_last,
                     key_bus.hop,
                     key_bus.weight,
                     key_bus.position,
                     key_bus.data_err
                 ),
                 item_text(
                     want.has_key,
                     want.key,
                     want.row_last,
                     want.hop,
                     want.weight,
                     want.position,
                     want.data_err
                 )
                 ));
          end
        end
        if (keys_seen == 0) first_key_cycle = cycle;
        last_key_cycle = cycle;
        keys_seen++;
      end

      if (rd_bus.req_valid && rd_bus.req_ready && !ctrl_bus.stop) begin
        int unsigned beats;
        longint unsigned first_line;
        beats = int'(rd_bus.req_beats_m1) + 1;
        first_line = longint'(rd_bus.req_addr) >> 6;
        if (rd_bus.req_addr[5:0] != 0)
          fail($sformatf("read address %010h not aligned", rd_bus.req_addr));
        if (beats > 4) fail($sformatf("read of %0d beats", beats));
        if (outstanding.exists(rd_bus.req_tag))
          fail($sformatf("tag %08h reused while outstanding", rd_bus.req_tag));
        if (int'(rd_bus.req_tag[31:30]) > test.hops || rd_bus.req_tag[31:30] == 0) begin
          fail($sformatf("tag %08h names hop %0d", rd_bus.req_tag, rd_bus.req_tag[31:30]));
        end
        bursts_seen[burst_key(rd_bus.req_tag[31:30], beats, first_line)]++;
        outstanding[rd_bus.req_tag] = beats;
        for (int unsigned b = 0; b < beats; b++) begin
          returned_beat_t item;
          item = '{
              tag: rd_bus.req_tag,
              beat: b,
              line: first_line + b,
              due: cycle + $urandom_range(test.latency_max, test.latency_min),
              err: 0
          };
          if (test.error_read >= 0 && reads_accepted == test.error_read && b == beats - 1) begin
            item.err = 1;
            error_burst = burst_key(rd_bus.req_tag[31:30], beats, first_line);
          end
          pending.push_back(item);
        end
        if (reads_accepted == 0) begin
          first_read_cycle = cycle;
          outstanding_sum  = 0;
        end
        last_read_cycle = cycle;
        reads_accepted++;
        if (outstanding.num() > max_outstanding) max_outstanding = outstanding.num();
      end

      if (rd_bus.rsp_valid) begin
        if (!outstanding.exists(rd_bus.rsp_tag)) begin
          fail("bench returned a beat of no read");
        end else begin
          outstanding[rd_bus.rsp_tag]--;
          if (outstanding[rd_bus.rsp_tag] == 0) outstanding.delete(rd_bus.rsp_tag);
        end
        if (rd_bus.rsp_err && !error_given) begin
          error_given = 1;
          error_cycle = cycle;
        end
      end

      if (ctrl_bus.stop && key_bus.valid && key_bus.ready) stop_keys++;
      if (ctrl_bus.stop && rd_bus.req_valid && rd_bus.req_ready) stop_reads++;
      if (ctrl_bus.stop && stop_q && key_bus.valid)
        fail("key item presented after the first cycle of a stop");
      if (ctrl_bus.stop && stop_q && rd_bus.req_valid)
        fail("read request presented after the first cycle of a stop");
      if (ctrl_bus.fetch_idle && outstanding.num() != 0) begin
        fail($sformatf("fetch_idle with %0d reads outstanding", outstanding.num()));
      end
      if (dut.records_q > max_records) max_records = dut.records_q;
      if (reads_accepted != 0) outstanding_sum += outstanding.num();
    end
  end

  // Drive the inputs between clock edges
  always @(negedge clk) begin
    if (!rst_n) begin
      front_bus.valid = 0;
      key_bus.ready = 0;
      rd_bus.req_ready = 0;
      rd_bus.rsp_valid = 0;
      presenting = 0;
      front_taken = 0;
    end else begin
      ctrl_bus.stop = stop_now;

      // Drop the returns of a stopped batch, as the memory interface does
      if (stop_now) begin
        pending.delete();
        outstanding.delete();
      end

      // Frontier items
      if (front_taken) begin
        void'(fronts.pop_front());
        presenting  = 0;
        front_taken = 0;
      end
      if (!presenting && running && fronts.size() != 0 && !stop_now && $urandom_range(
              99
          ) >= test.gap_percent) begin
        presenting = 1;
      end
      if (stop_now) presenting = 0;
      front_bus.valid = presenting;
      if (presenting) begin
        front_bus.hop = fronts[0].hop;
        front_bus.vertex = fronts[0].vertex;
        front_bus.position = fronts[0].position;
        front_bus.rp_lo = fronts[0].rp_lo;
        front_bus.rp_hi = fronts[0].rp_hi;
      end

      key_bus.ready = $urandom_range(99) < test.key_ready_percent;
      rd_bus.req_ready = $urandom_range(99) < test.req_ready_percent;

      // Return one due beat, picked at random among those due
      rd_bus.rsp_valid = 0;
      begin
        automatic int due[$];
        foreach (pending[i]) if (pending[i].due <= cycle) due.push_back(i);
        if (due.size() != 0) begin
          int pick;
          pick = due[$urandom_range(due.size()-1)];
          rd_bus.rsp_valid = 1;
          rd_bus.rsp_tag = pending[pick].tag;
          rd_bus.rsp_beat = BeatIndexWidth'(pending[pick].beat);
          rd_bus.rsp_err = pending[pick].err;
          rd_bus.rsp_data = line_data(pending[pick].line);
          pending.delete(pick);
        end
      end
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Run one batch and report it
  task automatic run_test(test_t t);
    bit stopped;
    longint idle_since;
    int unsigned errors_before;
    test = t;
    errors = 0;
    keys_seen = 0;
    reads_accepted = 0;
    error_given = 0;
    max_records = 0;
    max_outstanding = 0;
    build_test();
    $display("RUN %s: %0d frontier items, %0d key items expected", test.name, fronts.size(),
             expected_total);
    @(negedge clk);
    ctrl_bus.cfg = cfg;
    ctrl_bus.start = 1;
    stop_now = 0;
    ctrl_bus.stop = 0;
    test_start = cycle;
    last_key_cycle = cycle;
    stopped = 0;
    @(negedge clk);
    ctrl_bus.start = 0;
    running = 1;

    // Wait for every key, a stop point or a stall after an error response
    forever begin
      @(posedge clk);
      if (expected.size() == 0 && fronts.size() == 0) break;
      if (test.stop_after >= 0 && keys_seen >= test.stop_after) break;
      if (error_given && cycle - last_key_cycle > StallCycles && cycle - error_cycle > StallCycles)
        break;
      if (cycle - test_start > TestCycles) begin
        fail($sformatf(
             "watchdog: %0d of %0d keys after %0d cycles",
             keys_seen,
             expected_total,
             cycle - test_start
             ));
        break;
      end
    end

    if (test.stop_after >= 0 || test.error_read >= 0) begin
      if (test.error_read >= 0) begin
        if (!error_given) fail("no error response was given");
        else if (expected.size() == 0) fail("every key came out past an error response");
        else begin
          bit owner;
          longint unsigned keys[$];
          owner = 0;
          keys  = vertex_bursts[expected[0].vertex];
          foreach (keys[k]) begin
            if (keys[k] == error_burst) owner = 1;
          end
          if (!owner)
            fail($sformatf(
                 "output stopped at vertex %0d, which did not read the failing line",
                 expected[0].vertex
                 ));
        end
      end
      @(negedge clk);
      stop_now = 1;
      stopped  = 1;
      $display("INFO %s: stop after %0d of %0d keys, %0d reads outstanding", test.name, keys_seen,
               expected_total, outstanding.num());
    end

    // Drain and stay idle
    idle_since = -1;
    forever begin
      @(posedge clk);
      if (ctrl_bus.fetch_idle && outstanding.num() == 0 && pending.size() == 0) begin
        if (idle_since < 0) idle_since = cycle;
        if (cycle - idle_since >= 8) break;
      end else begin
        idle_since = -1;
      end
      if (cycle - test_start > 2 * TestCycles) begin
        fail($sformatf("watchdog: not idle, %0d reads outstanding", outstanding.num()));
        break;
      end
    end
    fronts.delete();
    running = 0;

    if (!stopped) begin
      if (keys_seen != expected_total)
        fail($sformatf("%0d keys, expected %0d", keys_seen, expected_total));
      foreach (bursts_expected[k]) begin
        if (!bursts_seen.exists(k) || bursts_seen[k] != bursts_expected[k]) begin
          fail($sformatf(
               "burst hop %0d line %09h beats %0d read %0d times, expected %0d",
               k[63:62],
               k[33:0],
               k[61:58],
               bursts_seen.exists(
                   k
               ) ? bursts_seen[k] : 0,
               bursts_expected[k]
               ));
        end
      end
      foreach (bursts_seen[k]) begin
        if (!bursts_expected.exists(k)) begin
          fail($sformatf(
               "burst hop %0d line %09h beats %0d read %0d times, expected none",
               k[63:62],
               k[33:0],
               k[61:58],
               bursts_seen[k]
               ));
        end
      end
    end
    if (test.check_records && max_records < MinRecordsInFlight) begin
      fail($sformatf("at most %0d records in flight, %0d wanted", max_records, MinRecordsInFlight));
    end
    if (test.check_reads) begin
      real average;
      average = real'(outstanding_sum) / real'(last_read_cycle - first_read_cycle + 1);
      $display("INFO %s: %.1f reads in flight on average from the first read to the last",
               test.name, average);
      if (average * 100.0 < real'(MinReadsPercent * FetchQuota)) begin
        fail($sformatf(
             "%.1f reads in flight on average, %0d%% of %0d wanted",
             average,
             MinReadsPercent,
             FetchQuota
             ));
      end
    end

    tests_run++;
    if (keys_seen > 1) begin
      $display(
          "INFO %s: %0d keys in %0d cycles from the first, %0d reads, at most %0d records and %0d reads in flight",
          test.name, keys_seen, last_key_cycle - first_key_cycle + 1, reads_accepted, max_records,
          max_outstanding);
    end
    if (errors == 0) begin
      $display("PASS %s: %0d cycles", test.name, cycle - test_start);
    end else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", test.name, errors);
    end
    expected.delete();
    @(negedge clk);
  endtask

  function automatic test_t base_test(string name);
    test_t t;
    t.name  = name;
    t.seeds = 20;
    t.hops  = 2;
    for (int h = 0; h < MaxHops; h++) begin
      t.fanout[h]   = pick_fanout();
      t.frontier[h] = 60;
      t.capacity[h] = 1 << 19;
    end
    t.weights = 1;
    t.vertex_count = $urandom_range(1 << 24, 1000);
    t.range_permille = 0;
    t.large_percent = 20;
    t.latency_min = 1;
    t.latency_max = 40;
    t.req_ready_percent = 80;
    t.key_ready_percent = 80;
    t.gap_percent = 20;
    t.stop_after = -1;
    t.error_read = -1;
    t.check_records = 0;
    t.check_reads = 0;
    return t;
  endfunction

  initial begin
    test_t t;
    pow2_only = $test$plusargs("pow2");
    cycle = 0;
    errors = 0;
    tests_run = 0;
    tests_failed = 0;
    running = 0;
    stop_now = 0;
    ctrl_bus.start = 0;
    ctrl_bus.stop = 0;
    ctrl_bus.test_mode = 0;
    ctrl_bus.cfg = '0;
    front_bus.valid = 0;
    key_bus.ready = 0;
    rd_bus.req_ready = 0;
    rd_bus.rsp_valid = 0;
    rd_bus.rsp_err = 0;
    rd_bus.rsp_tag = '0;
    rd_bus.rsp_beat = '0;
    rd_bus.rsp_data = '0;
    rst_n = 0;
    wait_cycles(ResetCycles);
    @(negedge clk);
    rst_n = 1;
    wait_cycles(2);
    if (ctrl_bus.fetch_idle !== 1'b1) begin
      $display("FAIL reset: fetch_idle %b after reset", ctrl_bus.fetch_idle);
      tests_failed++;
    end

    // Seeds only, some out of range
    t = base_test("seeds");
    t.hops = 0;
    t.seeds = 300;
    t.range_permille = 100;
    run_test(t);

    // Every degree class at every fanout, with and without weights
    for (int round = 0; round < 4; round++) begin
      t = base_test($sformatf("degrees_%0d", round));
      t.hops = 3;
      t.weights = round % 2;
      t.frontier = '{80, 80, 80};
      run_test(t);
    end

    // Each fanout of the list in turn
    begin
      automatic int unsigned fanouts[$] = '{1, 3, 10, 25, 32, 2, 4, 8, 16};
      foreach (fanouts[i]) begin
        if (pow2_only && (fanouts[i] & (fanouts[i] - 1)) != 0) continue;
        t = base_test($sformatf("fanout_%0d", fanouts[i]));
        t.hops = 1;
        t.fanout[0] = fanouts[i];
        t.frontier[0] = 100;
        t.large_percent = 50;
        run_test(t);
      end
    end

    // Column indices out of range
    t = base_test("range");
    t.range_permille = 30;
    run_test(t);

    // Small edge capacities
    t = base_test("edge_capacity");
    t.hops = 3;
    t.frontier = '{40, 40, 40};
    t.capacity = '{$urandom_range(100, 1), $urandom_range(100), $urandom_range(200, 50)};
    run_test(t);

    // Heavy back-pressure and slow acceptance of reads
    t = base_test("backpressure");
    t.key_ready_percent = 25;
    t.req_ready_percent = 40;
    t.latency_max = 100;
    run_test(t);

    // Long memory latency: records must pile up
    t = base_test("latency");
    t.hops = 1;
    t.fanout[0] = 16;
    t.frontier[0] = 300;
    t.large_percent = 30;
    t.latency_min = 100;
    t.latency_max = 250;
    t.key_ready_percent = 100;
    t.req_ready_percent = 100;
    t.gap_percent = 0;
    t.check_reads = 1;
    run_test(t);

    // Long latency and few reads per vertex: the slots must fill
    t = base_test("latency_records");
    t.hops = 1;
    t.weights = 0;
    t.fanout[0] = 8;
    t.frontier[0] = 300;
    t.large_percent = 0;
    t.latency_min = 100;
    t.latency_max = 250;
    t.key_ready_percent = 100;
    t.req_ready_percent = 100;
    t.gap_percent = 0;
    t.check_records = 1;
    run_test(t);

    // Fast memory and a table that always accepts
    t = base_test("rate");
    t.hops = 1;
    t.fanout[0] = 16;
    t.frontier[0] = 200;
    t.large_percent = 0;
    t.latency_min = 1;
    t.latency_max = 8;
    t.key_ready_percent = 100;
    t.req_ready_percent = 100;
    t.gap_percent = 0;
    run_test(t);

    // Stops at random points, each followed by a clean batch
    for (int round = 0; round < 3; round++) begin
      t = base_test($sformatf("stop_%0d", round));
      t.latency_min = 20;
      t.latency_max = 200;
      t.stop_after = $urandom_range(300, 0);
      run_test(t);
      t = base_test($sformatf("after_stop_%0d", round));
      run_test(t);
    end

    // An error response on one beat
    for (int round = 0; round < 2; round++) begin
      t = base_test($sformatf("read_error_%0d", round));
      t.error_read = $urandom_range(40, 0);
      t.latency_max = 100;
      run_test(t);
    end
    t = base_test("after_error");
    run_test(t);

    $display(
        "gna_subgraph_fetch_tb: %0d keys and %0d reads taken and dropped in a stop's first cycle",
        stop_keys, stop_reads);
    if (tests_run == 0) begin
      $display("FAIL gna_subgraph_fetch_tb: no test ran");
    end else if (tests_failed == 0) begin
      $display("PASS gna_subgraph_fetch_tb: %0d tests, %0d cycles", tests_run, cycle);
    end else begin
      $display("FAIL gna_subgraph_fetch_tb: %0d of %0d tests failed", tests_failed, tests_run);
    end
    $finish;
  end

endmodule
