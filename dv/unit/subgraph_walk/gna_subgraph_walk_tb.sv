// Subgraph walk unit testbench

module gna_subgraph_walk_tb;
  import gna_pkg::*;
  import gna_subgraph_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Slots = 64;
  localparam int unsigned IdleDelay = 8;
  localparam longint BatchCycles = 400000;
  localparam addr_t SeedRegion = 40'h10_0000_0000;
  localparam addr_t RowPtrRegion = 40'h40_0000_0000;

  // One batch as the testbench sees it
  typedef struct {
    string name;
    int unsigned seeds;
    int unsigned hops;
    int unsigned frontier_max;
    int unsigned split_pct;
    int unsigned ready_pct;
    int unsigned mem_ready_pct;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned append_pct;
    int stop_at;
    bit read_error;
    bit seed_error;
  } batch_t;

  // A read beat the memory model has yet to return
  typedef struct {
    longint due;
    addr_t addr;
    read_tag_t tag;
    int unsigned beat;
    bit err;
  } beat_t_;

  typedef struct {
    hop_t hop;
    logic [31:0] vertex;
    int unsigned position;
    logic [31:0] rp_lo;
    logic [31:0] rp_hi;
  } item_t;

  logic clk;
  logic gated_clk;
  logic gate_en;
  logic rst_n;
  vertex_count_t local_count;

  gna_sg_ctrl_if ctrl_bus ();
  gna_sg_vlist_if vlist_bus ();
  gna_rd_if rd_bus ();
  gna_sg_front_if front_bus ();

  gna_subgraph_walk dut (
      .clk_i        (gated_clk),
      .rst_ni       (rst_n),
      .ctrl         (ctrl_bus),
      .local_count_i(local_count),
      .vlist        (vlist_bus),
      .rd           (rd_bus),
      .front        (front_bus)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Clock gate of the top: open in reset, on start and while the walk is busy
  always_latch begin
    if (!clk) gate_en = !rst_n || ctrl_bus.start || !ctrl_bus.walk_idle || ctrl_bus.test_mode;
  end

  assign gated_clk = clk && gate_en;

  // Batch under test
  batch_t batch;
  logic [31:0] seed_words[$];
  global_id_t vertex_list[$];
  int unsigned hop_size[4];
  logic [31:0] rp_salt;
  item_t expected[$];
  int unsigned first_bad_item;

  // Run state
  longint cycle;
  longint gated_cycles;
  int tests_run;
  int tests_failed;
  int errors;
  int total_errors;
  bit running;
  bit stopped;
  bit stop_q;
  logic stop_first;
  int unsigned stop_reads;
  int unsigned stop_items;
  bit error_seen;
  int unsigned stop_delay;
  longint stop_cycle;

  // Memory model state
  beat_t_ pending[$];
  int unsigned requests_seen;
  int unsigned error_request;
  string reads_seen[$];
  string reads_expected[$];
  int unsigned rp_due;
  int unsigned rp_due_max;

  // Table model state
  int unsigned list_reads;
  int unsigned list_hop;
  int unsigned list_next;
  bit append_now;
  int unsigned model_count;
  int unsigned table_hop;
  int unsigned done_wait;
  bit list_pipe;
  global_id_t list_key_pipe;

  // Front monitor state
  int unsigned presented;
  int unsigned consumed[4];

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void fail(string message);
    $display("[%0d] ERROR %s: %s", cycle, batch.name, message);
    errors++;
  endfunction

  // Row pointers and other memory words, a hash of the address and the batch
  function automatic logic [31:0] mix(logic [31:0] value);
    logic [31:0] x;
    x = value ^ rp_salt;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    return x ^ (x >> 16);
  endfunction

  function automatic logic [31:0] word_at(addr_t addr);
    addr_t seed_base;
    addr_t offset;
    seed_base = SeedRegion + addr_t'(rp_salt[11:0]) * 256;
    if (addr >= seed_base && addr < seed_base + 4 * seed_words.size())
      return seed_words[(addr-seed_base)/4];
    if (addr >= RowPtrRegion) begin
      offset = (addr - RowPtrRegion) / 4;
      return mix(32'(offset));
    end
    return mix(32'(addr) ^ 32'hA5A5_0000);
  endfunction

  function automatic beat_t line_at(addr_t addr);
    beat_t data;
    for (int w = 0; w < BeatBytes / 4; w++) data[w*32+:32] = word_at(addr + addr_t'(4 * w));
    return data;
  endfunction

  function automatic string read_name(addr_t addr, int unsigned beats, hop_t hop);
    return $sformatf("hop %0d line %010h beats %0d", hop, addr, beats);
  endfunction

  // Build the batch: seeds, vertex list, frontier sizes, expected items and reads
  function automatic void build_batch();
    int unsigned count;
    global_id_t id;
    addr_t seed_base;
    addr_t line;
    int unsigned lines;
    seed_words.delete();
    vertex_list.delete();
    expected.delete();
    reads_expected.delete();
    rp_salt   = $urandom();
    seed_base = SeedRegion + addr_t'(rp_salt[11:0]) * 256;
    for (int unsigned i = 0; i < batch.seeds; i++) seed_words.push_back($urandom());

    // Local IDs of each hop, a prefix of the next
    count = 1 +
        $urandom_range((batch.seeds < batch.frontier_max ? batch.seeds : batch.frontier_max) - 1);
    hop_size[0] = count;
    for (int unsigned h = 1; h <= batch.hops; h++) begin
      count = count + $urandom_range(count);
      if (count > batch.frontier_max) count = batch.frontier_max;
      if (count < hop_size[h-1]) count = hop_size[h-1];
      hop_size[h] = count;
    end
    for (int unsigned j = 0; j < hop_size[batch.hops]; j++) begin
      do begin
        id = global_id_t'($urandom());
        if (chance(batch.split_pct)) id[3:0] = 4'hF;
        if (chance(batch.split_pct / 2)) id[9:0] = 10'h3FF;
      end while (id inside {vertex_list});
      vertex_list.push_back(id);
    end

    // Items in table order
    for (int unsigned i = 0; i < batch.seeds; i++)
    expected.push_back('{hop: '0, vertex: seed_words[i], position: i, rp_lo: '0, rp_hi: '0});
    for (int unsigned h = 1; h <= batch.hops; h++) begin
      for (int unsigned j = 0; j < hop_size[h-1]; j++) begin
        id = vertex_list[j];
        expected.push_back('{hop: hop_t'(h), vertex: 32'(id), position: j, rp_lo: mix(32'(id)),
                           rp_hi: mix(32'(id) + 1)});
        line = (RowPtrRegion + addr_t'(4 * id)) & ~addr_t'(63);
        reads_expected.push_back(read_name(line, id[3:0] == 4'hF ? 2 : 1, hop_t'(h)));
      end
    end

    // Seed lines, one beat each
    lines = (batch.seeds + 15) / 16;
    for (int unsigned l = 0; l < lines; l++)
    reads_expected.push_back(read_name(seed_base + addr_t'(64 * l), 1, '0));
    reads_expected.sort();
  endfunction

  // Memory model: random ready, random latency per beat, returns in any order
  always @(posedge clk) begin
    int pick;
    beat_t_ ready_beats[$];
    int ready_index[$];
    ready_beats.delete();
    ready_index.delete();
    if (!rst_n) begin
      pending.delete();
      rd_bus.req_ready <= 1'b0;
      rd_bus.rsp_valid <= 1'b0;
    end else begin
      // Row-pointer reads outstanding or waiting, as left by the last cycle
      if (rp_due > rp_due_max) rp_due_max = rp_due;
      if (rp_due > Slots) fail($sformatf("%0d row-pointer reads outstanding or waiting", rp_due));

      // Drop a request taken in the first cycle of a stop, as the memory interface does
      if (rd_bus.req_valid && rd_bus.req_ready && ctrl_bus.stop) begin
        if (stopped && !stop_first) fail("read request after the first cycle of a stop");
        stop_reads++;
      end else if (rd_bus.req_valid && rd_bus.req_ready) begin
        int unsigned beats;
        hop_t hop;
        beats = int'(rd_bus.req_beats_m1) + 1;
        hop   = rd_bus.req_tag[TagHopLsb+:HopWidth];
        if (stopped) fail("read request after stop");
        if (rd_bus.req_addr[5:0] != '0) fail($sformatf("unaligned read %010h", rd_bus.req_addr));
        if (hop == '0) begin
          for (int b = 0; b < beats; b++)
          reads_seen.push_back(read_name(rd_bus.req_addr + addr_t'(64 * b), 1, '0));
        end else begin
          reads_seen.push_back(read_name(rd_bus.req_addr, beats, hop));
          rp_due++;
        end
        for (int b = 0; b < beats; b++) begin
          beat_t_ beat;
          beat.due  = cycle + longint'($urandom_range(batch.latency_max, batch.latency_min));
          beat.addr = rd_bus.req_addr + addr_t'(64 * b);
          beat.tag  = rd_bus.req_tag;
          beat.beat = b;
          beat.err  = batch.read_error && requests_seen == error_request && b == beats - 1;
          pending.push_back(beat);
        end
        requests_seen++;
      end

      // Drop the returns of a stopped batch, as the memory interface does
      if (ctrl_bus.stop) pending.delete();

      foreach (pending[p]) begin
        if (pending[p].due <= cycle) begin
          ready_beats.push_back(pending[p]);
          ready_index.push_back(p);
        end
      end
      if (ready_beats.size() > 0) begin
        pick = $urandom_range(ready_beats.size() - 1);
        rd_bus.rsp_valid <= 1'b1;
        rd_bus.rsp_data  <= line_at(ready_beats[pick].addr);
        rd_bus.rsp_tag   <= ready_beats[pick].tag;
        rd_bus.rsp_beat  <= BeatIndexWidth'(ready_beats[pick].beat);
        rd_bus.rsp_err   <= ready_beats[pick].err;
        pending.delete(ready_index[pick]);
      end else begin
        rd_bus.rsp_valid <= 1'b0;
        rd_bus.rsp_data  <= 'x;
        rd_bus.rsp_tag   <= 'x;
        rd_bus.rsp_beat  <= 'x;
        rd_bus.rsp_err   <= 1'b0;
      end
      rd_bus.req_ready <= chance(batch.mem_ready_pct);
    end
  end

  // Table model: the vertex list port, local IDs growing as items are taken,
  // and hops_done and hop_ids as the command unit drives them
  function automatic int unsigned id_target();
    int unsigned frontier;
    int unsigned base;
    if (table_hop > batch.hops) return hop_size[batch.hops];
    frontier = (table_hop == 0) ? batch.seeds : hop_size[table_hop-1];
    base = (table_hop == 0) ? 0 : hop_size[table_hop-1];
    if (consumed[table_hop] >= frontier) return hop_size[table_hop];
    return base + (hop_size[table_hop] - base) * consumed[table_hop] / frontier;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      append_now <= 1'b0;
      local_count <= '0;
      ctrl_bus.hops_done <= '0;
      ctrl_bus.hop_ids <= '0;
      list_pipe <= '0;
      vlist_bus.rsp_valid <= 1'b0;
      vlist_bus.req_ready <= 1'b1;
    end else if (ctrl_bus.start) begin
      append_now <= 1'b0;
      model_count = 0;
      local_count <= '0;
      table_hop = 0;
      done_wait = 0;
      ctrl_bus.hops_done <= '0;
      ctrl_bus.hop_ids <= '0;
      list_pipe <= 1'b0;
      vlist_bus.rsp_valid <= list_pipe;
      vlist_bus.rsp_key <= list_key_pipe;
      vlist_bus.req_ready <= 1'b1;
    end else begin
      // Vertex list reads, data two cycles later
      if (vlist_bus.req_valid && vlist_bus.req_ready) begin
        int unsigned j;
        j = int'(vlist_bus.req_local_id);
        if (j >= int'(local_count))
          fail($sformatf("vertex list entry %0d read at count %0d", j, local_count));
        if (list_hop > batch.hops || j != list_next)
          fail($sformatf(
               "vertex list entry %0d read, %0d of hop %0d expected", j, list_next, list_hop));
        list_next++;
        while (list_hop <= batch.hops && list_next == hop_size[list_hop-1]) begin
          list_hop++;
          list_next = 0;
        end
        list_reads++;
      end
      list_pipe <= vlist_bus.req_valid && vlist_bus.req_ready;
      if (int'(vlist_bus.req_local_id) < vertex_list.size())
        list_key_pipe <= vertex_list[vlist_bus.req_local_id];
      else list_key_pipe <= 'x;
      vlist_bus.rsp_valid <= list_pipe;
      vlist_bus.rsp_key   <= list_pipe ? list_key_pipe : 'x;

      // Append one ID at a time; the list write takes the read port for its cycle
      if (append_now) local_count <= local_count + 1'b1;
      if (!stopped && model_count < id_target() && chance(batch.append_pct)) begin
        append_now <= 1'b1;
        model_count++;
        vlist_bus.req_ready <= 1'b0;
      end else begin
        append_now <= 1'b0;
        vlist_bus.req_ready <= 1'b1;
      end

      // A hop is done a few cycles after its last item and its last ID
      if (!stopped && table_hop <= batch.hops && !append_now && model_count == hop_size[table_hop]
          && int'(local_count) == hop_size[table_hop]
          && consumed[table_hop] == ((table_hop == 0) ? batch.seeds : hop_size[table_hop-1])) begin
        if (done_wait == 0) done_wait = 1 + $urandom_range(6);
        else if (--done_wait == 0) begin
          ctrl_bus.hops_done <= 3'(table_hop + 1);
          ctrl_bus.hop_ids[table_hop] <= local_count;
          table_hop++;
        end
      end
    end
  end

  // Fetch model: random ready, every item checked in order
  always @(posedge clk) begin
    if (!rst_n) begin
      front_bus.ready <= 1'b0;
    end else begin
      // Ignore an item taken in the first cycle of a stop, as the fetch does
      if (front_bus.valid && front_bus.ready && ctrl_bus.stop) begin
        if (stopped && !stop_first) fail("item presented after the first cycle of a stop");
        stop_items++;
      end else if (front_bus.valid && front_bus.ready) begin
        item_t want;
        if (stopped) fail("item presented after stop");
        if (presented >= expected.size()) begin
          fail($sformatf("item %0d beyond the %0d expected", presented, expected.size()));
        end else begin
          want = expected[presented];
          if (presented >= first_bad_item)
            fail($sformatf("item %0d presented, its read returned an error", presented));
          if (front_bus.hop !== want.hop || front_bus.vertex !== want.vertex ||
              front_bus.position !== PositionWidth'(want.position) ||
              (want.hop != '0 && (front_bus.rp_lo !== want.rp_lo || front_bus.rp_hi !== want.rp_hi)))
            fail($sformatf(
                 "item %0d: hop %0d vertex %08h position %0d rp %08h %08h, expected %0d %08h %0d %08h %08h",
                 presented,
                 front_bus.hop,
                 front_bus.vertex,
                 front_bus.position,
                 front_bus.rp_lo,
                 front_bus.rp_hi,
                 want.hop,
                 want.vertex,
                 want.position,
                 want.rp_lo,
                 want.rp_hi
                 ));
          consumed[want.hop]++;
          if (want.hop != '0) rp_due--;
        end
        presented++;
      end
      front_bus.ready <= chance(batch.ready_pct);
    end
  end

  // Mark the first cycle of a stop, in which the walk may still request and present
  always @(posedge clk) stop_q <= rst_n && ctrl_bus.stop;
  assign stop_first = ctrl_bus.stop && !stop_q;

  // Cycle count, stop, and idle only with nothing outstanding
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!gate_en) gated_cycles <= gated_cycles + 1;
    if (rst_n && ctrl_bus.walk_idle && (pending.size() > 0 || rd_bus.rsp_valid))
      fail($sformatf("walk idle with %0d read beats outstanding", pending.size() + rd_bus.rsp_valid
           ));
    if (rst_n && running && !stopped) begin
      if ((batch.stop_at >= 0 && cycle >= stop_cycle) || (error_seen && stop_delay == 0)) begin
        ctrl_bus.stop <= 1'b1;
        stopped <= 1'b1;
      end
      if (error_seen && stop_delay > 0) stop_delay <= stop_delay - 1;
    end

    // The command unit stops the batch two cycles after an error response
    if (rst_n && rd_bus.rsp_valid && rd_bus.rsp_err && !error_seen) begin
      error_seen <= 1'b1;
      stop_delay <= 2;
      mark_error_item(rd_bus.rsp_tag,
                      SeedRegion + addr_t'(rp_salt[11:0]) * 256
                      + addr_t'(64 * (int'(rd_bus.rsp_tag[SeedCountWidth-1:0]) + int'(rd_bus.rsp_beat))));
    end
  end

  // Find the first item that an error beat keeps back
  function automatic void mark_error_item(read_tag_t tag, addr_t addr);
    hop_t hop;
    hop = tag[TagHopLsb+:HopWidth];
    if (hop == '0) begin
      int unsigned line;
      line = int'((addr - (SeedRegion + addr_t'(rp_salt[11:0]) * 256)) / 64);
      if (16 * line < first_bad_item) first_bad_item = 16 * line;
    end else begin
      int unsigned index;
      index = batch.seeds;
      for (int unsigned h = 1; h <= batch.hops; h++) begin
        for (int unsigned j = 0; j < hop_size[h-1]; j++) begin
          if (h == hop && 32'(vertex_list[j]) == 32'(tag[GlobalIdWidth-1:0]) && index < first_bad_item)
            first_bad_item = index;
          index++;
        end
      end
    end
  endfunction

  // Run one batch from start to idle and check what it did
  task automatic run_batch();
    longint started;
    int unsigned lines;
    errors = 0;
    tests_run++;
    build_batch();
    $display("[%0d] %s: %0d seeds, %0d hops, local IDs %0d %0d %0d %0d%s%s", cycle, batch.name,
             batch.seeds, batch.hops, hop_size[0], hop_size[1], hop_size[2], hop_size[3],
             batch.stop_at >= 0 ? ", stopped" : "", batch.read_error ? ", read error" : "");
    presented  = 0;
    consumed   = '{default: 0};
    list_reads = 0;
    list_hop   = 1;
    list_next  = 0;
    while (list_hop <= batch.hops && list_next == hop_size[list_hop-1]) list_hop++;
    reads_seen.delete();
    rp_due = 0;
    rp_due_max = 0;
    requests_seen = 0;
    lines = (batch.seeds + 15) / 16;
    error_request = batch.seed_error ? $urandom_range((lines - 1) / 4) :
        $urandom_range(lines / 4 + hop_size[0] - 1);
    first_bad_item = expected.size();
    error_seen = 0;
    stopped = 0;
    stop_cycle = cycle + batch.stop_at + 2;

    // Start with the last batch's hop counts still on the bus for one cycle
    if (!ctrl_bus.walk_idle) fail("walk not idle before start");
    ctrl_bus.cfg.hops <= hop_t'(batch.hops);
    ctrl_bus.cfg.seed_count <= SeedCountWidth'(batch.seeds);
    ctrl_bus.cfg.seed_list_addr <= SeedRegion + addr_t'(rp_salt[11:0]) * 256;
    ctrl_bus.cfg.row_ptr_addr <= RowPtrRegion;
    // A stop may still be asserted in the start cycle
    ctrl_bus.start <= 1'b1;
    if (chance(50)) ctrl_bus.stop <= 1'b0;
    running = 1;
    started = cycle;
    @(posedge clk);
    ctrl_bus.start <= 1'b0;
    ctrl_bus.stop  <= 1'b0;
    @(posedge clk);

    // Wait for the walk to finish or drain
    while (!ctrl_bus.walk_idle && cycle - started < BatchCycles) @(posedge clk);
    if (!ctrl_bus.walk_idle) fail("watchdog: walk not idle");
    repeat (IdleDelay) @(posedge clk);
    if (!ctrl_bus.walk_idle) fail("walk busy again without a start");
    if (pending.size() > 0) fail($sformatf("idle with %0d beats outstanding", pending.size()));
    running = 0;

    // A batch that ran to its end presented every item and read every line once
    if (!stopped) begin
      if (presented != expected.size())
        fail($sformatf("%0d of %0d items presented", presented, expected.size()));
      if (list_reads != hop_size[0] + (batch.hops > 1 ? hop_size[1] : 0) + (batch.hops > 2 ? hop_size[2] : 0))
        fail($sformatf("%0d vertex list reads", list_reads));
      reads_seen.sort();
      if (reads_seen != reads_expected) begin
        fail($sformatf("%0d reads, %0d expected", reads_seen.size(), reads_expected.size()));
        foreach (reads_seen[r])
        if (!(reads_seen[r] inside {reads_expected})) begin
          fail($sformatf("unexpected read %s", reads_seen[r]));
          break;
        end
        foreach (reads_expected[r])
        if (!(reads_expected[r] inside {reads_seen})) begin
          fail($sformatf("missing read %s", reads_expected[r]));
          break;
        end
      end
    end else begin
      // A stopped batch may stop short, but what it presented is a prefix
      if (presented > expected.size()) fail("more items than the batch has");
      // A stop for another reason drops the error beat if it was not yet back
      if (batch.read_error && !error_seen && batch.stop_at < 0)
        fail("the error beat never returned");
    end

    $display(
        "[%0d] %s: %0d of %0d items, %0d reads, %0d row-pointer reads at most outstanding or waiting, %0d cycles",
        cycle, batch.name, presented, expected.size(), reads_seen.size(), rp_due_max,
        cycle - started);
    if (errors == 0) begin
      $display("PASS %s", batch.name);
    end else begin
      $display("FAIL %s: %0d errors", batch.name, errors);
      tests_failed++;
      total_errors += errors;
    end
  endtask

  function automatic batch_t make_batch(string name, int unsigned seeds, int unsigned hops,
                                        int unsigned frontier_max);
    batch_t b;
    b.name = name;
    b.seeds = seeds;
    b.hops = hops;
    b.frontier_max = frontier_max;
    b.split_pct = 20;
    b.ready_pct = 70;
    b.mem_ready_pct = 80;
    b.latency_min = 4;
    b.latency_max = 60;
    b.append_pct = 60;
    b.stop_at = -1;
    b.read_error = 0;
    b.seed_error = 0;
    return b;
  endfunction

  initial begin
    int unsigned count;
    cycle = 0;
    gated_cycles = 0;
    tests_run = 0;
    tests_failed = 0;
    total_errors = 0;
    running = 0;
    stopped = 0;
    error_seen = 0;
    stop_delay = 0;
    batch = make_batch("reset", 1, 1, 1);
    rst_n = 1'b0;
    ctrl_bus.start = 1'b0;
    ctrl_bus.stop = 1'b0;
    ctrl_bus.cfg = '0;
    ctrl_bus.test_mode = 1'b0;
    ctrl_bus.finish = 1'b0;
    ctrl_bus.batch_end = 1'b0;
    $display("gna_subgraph_walk_tb: start");
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!ctrl_bus.walk_idle) begin
      $display("FAIL gna_subgraph_walk_tb: not idle after reset");
      $fatal(1);
    end

    // Directed batches
    batch = make_batch("one_seed", 1, 1, 1);
    run_batch();
    batch = make_batch("seeds_and_one_hop", 37, 1, 40);
    run_batch();
    batch = make_batch("three_hops", 70, 3, 400);
    run_batch();
    batch = make_batch("split_lines", 20, 2, 200);
    batch.split_pct = 90;
    run_batch();
    batch = make_batch("slow_fetch", 40, 2, 300);
    batch.ready_pct = 5;
    run_batch();
    batch = make_batch("long_latency", 128, 2, 600);
    batch.latency_min = 100;
    batch.latency_max = 250;
    batch.ready_pct = 100;
    batch.mem_ready_pct = 100;
    run_batch();
    batch = make_batch("full_seed_list", MaxSeeds, 1, 300);
    batch.ready_pct = 100;
    run_batch();
    batch = make_batch("slow_table", 30, 3, 200);
    batch.append_pct = 10;
    run_batch();
    batch = make_batch("stop_in_seeds", 200, 2, 300);
    batch.stop_at = 10;
    run_batch();
    batch = make_batch("stop_in_hops", 50, 3, 400);
    batch.stop_at = 150;
    run_batch();
    batch = make_batch("seed_read_error", 300, 2, 200);
    batch.read_error = 1;
    batch.seed_error = 1;
    run_batch();
    batch = make_batch("read_error", 100, 2, 200);
    batch.read_error = 1;
    run_batch();
    batch = make_batch("after_error", 25, 2, 100);
    run_batch();

    // Random batches
    for (int unsigned r = 0; r < 24; r++) begin
      batch = make_batch(
          $sformatf(
              "random_%0d", r
          ),
          1 + $urandom_range(
              300
          ),
          1 + $urandom_range(
              2
          ),
          1 + $urandom_range(
              500)
      );
      batch.split_pct = $urandom_range(60);
      batch.ready_pct = 5 + $urandom_range(95);
      batch.mem_ready_pct = 20 + $urandom_range(80);
      batch.latency_max = 4 + $urandom_range(200);
      batch.append_pct = 5 + $urandom_range(95);
      if (chance(25)) batch.stop_at = $urandom_range(3000);
      if (chance(20)) batch.read_error = 1;
      run_batch();
    end

    $display("gna_subgraph_walk_tb: %0d cycles, %0d with the clock gated", cycle, gated_cycles);
    $display(
        "gna_subgraph_walk_tb: %0d reads and %0d items taken and dropped in a stop's first cycle",
        stop_reads, stop_items);
    if (tests_failed == 0 && total_errors == 0 && tests_run > 0) begin
      $display("PASS gna_subgraph_walk_tb: %0d tests, %0d cycles", tests_run, cycle);
      $finish;
    end else begin
      $display("FAIL gna_subgraph_walk_tb: %0d of %0d tests failed, %0d errors", tests_failed,
               tests_run, total_errors);
      $fatal(1);
    end
  end

endmodule
