// Subgraph table unit testbench

module gna_subgraph_table_tb;
  import gna_subgraph_pkg::*;
  import gna_subgraph_table_tb_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned SweepCycles = Buckets;
  localparam int unsigned ProgressCycles = 10000;
  localparam int unsigned QuietCycles = 4;
  localparam int unsigned MaxLatency = 64;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned MaxGap = 16;
  localparam longint TotalCycles = 400000;

  // One entry of the offer queue: an item, or one cycle without one
  typedef struct {
    bit idle;
    table_item_t item;
  } offer_t;

  typedef struct {
    int unsigned local_id;
    longint due;
  } read_t;

  logic clk;
  logic rst_n;
  logic batch_start;
  vertex_count_t capacity;
  logic batch_end;
  logic stop;
  logic hold;
  logic sweep;
  epoch_t epoch;
  vertex_count_t local_count;
  logic lookup;
  logic stash_insert;

  gna_sg_key_if key_bus ();
  gna_sg_local_if result_bus ();
  gna_sg_vlist_if vlist_bus ();

  gna_subgraph_table dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .batch_start_i (batch_start),
      .capacity_i    (capacity),
      .batch_end_i   (batch_end),
      .stop_i        (stop),
      .hold_i        (hold),
      .sweep_o       (sweep),
      .epoch_o       (epoch),
      .local_count_o (local_count),
      .lookup_o      (lookup),
      .stash_insert_o(stash_insert),
      .key           (key_bus),
      .result        (result_bus),
      .vlist         (vlist_bus)
  );

  table_model model;
  longint cycle;
  longint test_start;
  longint watchdog;
  int tests_run;
  int tests_failed;
  string only_test;

  // Latency of the table, measured from the first result
  int latency;

  // Driver state
  offer_t offers[$];
  bit presenting;
  table_item_t presented;
  int unsigned read_ids[$];
  bit start_request;
  bit end_request;
  int unsigned stop_request;
  int unsigned hold_pct;
  int unsigned hold_max;
  int unsigned hold_left;
  bit hold_forced;
  int unsigned read_pct;
  int unsigned random_lookups;
  bit reads_open;

  // Monitor state
  bit in_reset;
  bit batch_active;
  table_result_t expected[$];
  read_t reads[$];
  longint fresh_out_at[$];
  longint error_at;
  int unsigned lookups_seen;
  int unsigned stash_inserts_seen;
  int unsigned ready_low_cycles;
  longint accepted_total;
  longint accepted_in_test;
  longint offered_cycles;
  longint open_accepts;
  longint checked_results;
  longint checked_reads;
  bit sweep_pending;
  longint sweep_from;
  longint sweep_until;
  bit sweep_running;
  longint sweep_started;
  int unsigned sweep_length;
  int unsigned sweeps_done;
  bit stray_sweep_reported;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic global_id_t random_key();
    return global_id_t'($urandom());
  endfunction

  function automatic table_item_t make_item(bit has_key, global_id_t key);
    table_item_t item;
    item.has_key = has_key;
    item.key = has_key ? key : random_key();
    item.row_last = 1'($urandom());
    item.hop = hop_t'($urandom());
    item.weight = 8'($urandom());
    item.position = $urandom();

    // Carry a data error now and then: a range or row pointer error on an item
    // without a key, an edge capacity error on a key, which is still looked up
    item.data_err = DataOk;
    if (chance(4)) item.data_err = has_key ? DataEdgeCap : (chance(50) ? DataRange : DataRowPtr);
    return item;
  endfunction

  // Offer queue
  function automatic void offer_key(global_id_t key);
    offer_t offer;
    offer.idle = 0;
    offer.item = make_item(1, key);
    offers.push_back(offer);
  endfunction

  function automatic void offer_keys(global_id_t keys[$]);
    foreach (keys[k]) offer_key(keys[k]);
  endfunction

  function automatic void offer_empty();
    offer_t offer;
    offer.idle = 0;
    offer.item = make_item(0, '0);
    offers.push_back(offer);
  endfunction

  function automatic void offer_idle(int unsigned count);
    offer_t offer;
    offer.idle = 1;
    offer.item = make_item(0, '0);
    repeat (count) offers.push_back(offer);
  endfunction

  function automatic void shuffle_keys(ref global_id_t keys[$]);
    for (int i = keys.size() - 1; i > 0; i--) begin
      int j = $urandom_range(i);
      global_id_t swap = keys[i];
      keys[i] = keys[j];
      keys[j] = swap;
    end
  endfunction

  // Results
  function automatic void compare_result(table_result_t want);
    string where;
    where = $sformatf("result of the item accepted in cycle %0d (key %06h%s)", want.accepted_at,
                      want.item.key, want.item.has_key ? "" : ", no key");
    if (latency >= 0 && cycle != want.accepted_at + latency)
      model.fail($sformatf("%s came in cycle %0d, latency %0d expected", where, cycle, latency));
    if (result_bus.has_key !== want.item.has_key)
      model.fail($sformatf("%s: has_key %b", where, result_bus.has_key));
    if (want.item.has_key && result_bus.key !== want.item.key)
      model.fail($sformatf("%s: key %06h", where, result_bus.key));
    if (result_bus.row_last !== want.item.row_last || result_bus.hop !== want.item.hop ||
        result_bus.weight !== want.item.weight || result_bus.position !== want.item.position)
      model.fail($sformatf("%s: row_last %b hop %0d weight %02h position %08h, expected %b %0d %02h %08h",
                           where, result_bus.row_last, result_bus.hop, result_bus.weight,
                           result_bus.position, want.item.row_last, want.item.hop,
                           want.item.weight, want.item.position));
    if (result_bus.data_err !== want.item.data_err)
      model.fail($sformatf("%s: data_err %s, expected %s", where, result_bus.data_err.name(),
                           want.item.data_err.name()));
    else if (want.item.data_err != DataOk) model.hit($sformatf("data error %s", want.item.data_err.name()));
    if (result_bus.status !== want.status)
      model.fail($sformatf("%s: status %s, expected %s", where, result_bus.status.name(),
                           want.status.name()));
    if (result_bus.fresh !== want.fresh)
      model.fail($sformatf("%s: fresh %b, expected %b", where, result_bus.fresh, want.fresh));
    if (want.item.has_key && want.status == LookupOk && result_bus.local_id !== want.local_id)
      model.fail($sformatf("%s: local ID %0d, expected %0d", where, result_bus.local_id,
                           want.local_id));
    if (want.fresh && result_bus.fresh === 1'b1) fresh_out_at.push_back(cycle);
    checked_results++;
  endfunction

  // Check that each sweep lasts exactly SweepCycles cycles and starts where one is due
  task automatic check_sweep();
    if (sweep === 1'b1) begin
      if (sweep_running) sweep_length++;
      else if (sweep_pending && cycle >= sweep_from && cycle <= sweep_until) begin
        sweep_running = 1;
        sweep_pending = 0;
        sweep_started = cycle;
        sweep_length = 1;
      end else if (!stray_sweep_reported) begin
        model.fail($sformatf("sweep_o high in cycle %0d with no sweep due", cycle));
        stray_sweep_reported = 1;
      end
    end else begin
      if (sweep_running) begin
        sweep_running = 0;
        sweeps_done++;
        if (sweep_length != SweepCycles)
          model.fail($sformatf("sweep from cycle %0d lasted %0d cycles", sweep_started,
                               sweep_length));
        else $display("[%0d] %s: sweep of %0d cycles from cycle %0d", cycle, model.test,
                      sweep_length, sweep_started);
      end
      if (sweep_pending && cycle >= sweep_until) begin
        model.fail($sformatf("no sweep started in cycles %0d to %0d", sweep_from, sweep_until));
        sweep_pending = 0;
      end
    end
  endtask

  task automatic monitor();
    bit accepted;
    bit stop_now;
    table_result_t want;

    if (rst_n !== 1'b1) begin
      in_reset = 1;
      return;
    end

    // Expect the sweep in the first or second cycle out of reset
    if (in_reset) begin
      in_reset = 0;
      sweep_pending = 1;
      sweep_running = 0;
      sweep_from = cycle;
      sweep_until = cycle + 1;
      stray_sweep_reported = 0;
    end
    check_sweep();

    if (epoch !== epoch_t'(model.epoch))
      model.fail($sformatf("epoch_o %0d in cycle %0d, expected %0d", epoch, cycle, model.epoch));

    // Check key.ready
    stop_now = stop === 1'b1;
    accepted = key_bus.valid === 1'b1 && key_bus.ready === 1'b1;
    if (key_bus.ready === 1'b1 && (sweep === 1'b1 || hold === 1'b1 || model.stopped))
      model.fail($sformatf("key.ready high in cycle %0d with%s%s%s", cycle,
                           sweep === 1'b1 ? " a sweep" : "", hold === 1'b1 ? " hold_i" : "",
                           model.stopped ? " the batch stopped" : ""));
    if (key_bus.ready !== 1'b1 && batch_active && sweep !== 1'b1 && hold !== 1'b1 && !stop_now &&
        !model.stopped && !model.failed) begin
      ready_low_cycles++;
      model.fail($sformatf("key.ready low in cycle %0d without a sweep, hold or stop", cycle));
    end
    if (key_bus.valid === 1'b1 && batch_active && sweep !== 1'b1 && hold !== 1'b1 && !stop_now &&
        !model.stopped && !model.failed) begin
      offered_cycles++;
      if (accepted) open_accepts++;
    end

    // Look up an accepted item in the model
    if (accepted) begin
      accepted_total++;
      accepted_in_test++;
      presenting = 0;
      if (!batch_active) model.fail($sformatf("key accepted in cycle %0d outside a batch", cycle));
      else if (!stop_now && !model.stopped && !model.failed) begin
        want = model.lookup(presented, cycle);
        expected.push_back(want);
        if (model.failed) error_at = cycle;
      end
    end
    if (lookup === 1'b1) lookups_seen++;
    if (stash_insert === 1'b1) stash_inserts_seen++;

    // Check results in order at a fixed latency. A result due in the cycle of
    // a stop may or may not come, and none may come after it.
    if (result_bus.valid === 1'b1) begin
      if (expected.size() == 0) begin
        model.fail($sformatf("result in cycle %0d with no item expected (key %06h)", cycle,
                             result_bus.key));
      end else begin
        want = expected.pop_front();
        if (latency < 0) begin
          latency = int'(cycle - want.accepted_at);
          $display("[%0d] %s: latency %0d cycles, measured on the first result", cycle,
                   model.test, latency);
          if (latency < 1 || latency > MaxLatency)
            model.fail($sformatf("latency %0d out of range", latency));
        end
        compare_result(want);
      end
    end
    while (expected.size() > 0 && latency >= 0 && expected[0].accepted_at + latency <= cycle) begin
      want = expected.pop_front();
      if (!stop_now)
        model.fail($sformatf("no result for the item accepted in cycle %0d (key %06h)",
                             want.accepted_at, want.item.key));
    end
    if (latency < 0 && expected.size() > 0 && cycle - expected[0].accepted_at > MaxLatency) begin
      model.fail($sformatf("no result within %0d cycles", MaxLatency));
      expected.delete();
    end
    if (stop_now) begin
      expected.delete();
      model.stopped = 1;
    end

    // Check vertex list data
    if (vlist_bus.req_valid === 1'b1 && vlist_bus.req_ready === 1'b1) begin
      read_t read;
      read.local_id = read_ids.pop_front();
      read.due = cycle + ReadLatency;
      reads.push_back(read);
    end
    if (reads.size() > 0 && reads[0].due == cycle) begin
      read_t read = reads.pop_front();
      if (vlist_bus.rsp_valid !== 1'b1)
        model.fail($sformatf("no vertex list data in cycle %0d for local ID %0d", cycle,
                             read.local_id));
      else if (read.local_id >= model.vertex_list.size())
        model.fail($sformatf("bench read local ID %0d past the list", read.local_id));
      else if (vlist_bus.rsp_key !== model.vertex_list[read.local_id])
        model.fail($sformatf("vertex list entry %0d is %06h, expected %06h", read.local_id,
                             vlist_bus.rsp_key, model.vertex_list[read.local_id]));
      checked_reads++;
    end else if (vlist_bus.rsp_valid === 1'b1) begin
      model.fail($sformatf("vertex list data in cycle %0d with no read due", cycle));
    end

    // Apply batch boundaries after this cycle's checks
    if (batch_start === 1'b1) begin
      model.start_batch(int'(capacity));
      batch_active = 1;
      lookups_seen = 0;
      stash_inserts_seen = 0;
      fresh_out_at.delete();
    end
    if (batch_end === 1'b1) begin
      batch_active = 0;
      if (model.epoch == EpochLast) begin
        sweep_pending = 1;
        sweep_from = cycle + 1;
        sweep_until = cycle + 1;
      end
    end
  endtask

  task automatic drive();
    offer_t offer;

    batch_start <= start_request;
    batch_end <= end_request;
    stop <= stop_request > 0;
    start_request = 0;
    end_request = 0;
    if (stop_request > 0) stop_request--;

    // Drive hold_i in random runs
    if (hold_left > 0) hold_left--;
    else if (hold_pct > 0) hold_left = chance(hold_pct) ? $urandom_range(hold_max, 1) : 0;
    hold <= hold_forced || hold_left > 0;

    // Present each item until it is accepted
    if (!presenting && offers.size() > 0) begin
      offer = offers.pop_front();
      if (!offer.idle) begin
        presenting = 1;
        presented  = offer.item;
      end
    end
    key_bus.valid <= presenting;
    if (presenting) begin
      key_bus.has_key <= presented.has_key;
      key_bus.key <= presented.key;
      key_bus.row_last <= presented.row_last;
      key_bus.hop <= presented.hop;
      key_bus.weight <= presented.weight;
      key_bus.position <= presented.position;
      key_bus.data_err <= presented.data_err;
    end else begin
      key_bus.data_err <= data_err_e'($urandom());
      key_bus.has_key <= 1'($urandom());
      key_bus.key <= random_key();
    end

    // Request vertex list reads, and random ones of entries whose result is out
    if (reads_open && batch_active && !model.stopped && read_ids.size() == 0 && read_pct > 0 &&
        fresh_out_at.size() > 0 && chance(read_pct)) begin
      int unsigned ready_ids = 0;
      while (ready_ids < fresh_out_at.size() && fresh_out_at[ready_ids] < cycle) ready_ids++;
      if (ready_ids > 0) read_ids.push_back($urandom_range(ready_ids - 1));
    end
    vlist_bus.req_valid <= read_ids.size() > 0;
    vlist_bus.req_local_id <= read_ids.size() > 0 ? local_id_t'(read_ids[0]) : local_id_t'($urandom());
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle - test_start > watchdog || cycle > TotalCycles) begin
      model.fail($sformatf("watchdog: test still running after %0d cycles", cycle - test_start));
      $display("FAIL %s", model.test);
      $display("FAIL gna_subgraph_table_tb: watchdog");
      $fatal(1);
    end
    if ((cycle - test_start) % longint'(ProgressCycles) == 0)
      $display("[%0d] %s: %0d items accepted, %0d results checked", cycle, model.test,
               accepted_in_test, checked_results);
    monitor();
    drive();
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) step();
  endtask

  // Reset the table and clear the bench's state
  task automatic reset_table(int unsigned cycles = ResetCycles);
    rst_n <= 1'b0;
    run_cycles(cycles);
    offers.delete();
    presenting = 0;
    key_bus.valid <= 1'b0;
    vlist_bus.req_valid <= 1'b0;
    read_ids.delete();
    reads.delete();
    expected.delete();
    start_request = 0;
    end_request = 0;
    stop_request = 0;
    batch_active = 0;
    reads_open = 0;
    model.reset();
    rst_n <= 1'b1;
    step();
  endtask

  task automatic wait_sweep_end();
    while (sweep_pending || sweep_running) step();
  endtask

  task automatic start_batch(int unsigned batch_capacity = MaxVertices);
    capacity <= vertex_count_t'(batch_capacity);
    start_request = 1;
    step();
    while (!batch_active) step();
    reads_open = 1;
    $display("[%0d] %s: batch of epoch %0d, capacity %0d", cycle, model.test, model.epoch,
             batch_capacity);
  endtask

  // Wait for every offered item and its result. After an error or a stop the
  // offers still queued are dropped a while later, because the table may
  // take no more.
  task automatic wait_quiet();
    int unsigned after_error = 0;
    while (presenting || offers.size() > 0 || expected.size() > 0 || read_ids.size() > 0 ||
           reads.size() > 0) begin
      if (model.failed || model.stopped) begin
        after_error++;
        if (after_error > 2 * MaxLatency) begin
          offers.delete();
          presenting = 0;
        end
      end
      step();
    end
    run_cycles(QuietCycles);
  endtask

  // Read back every entry of the vertex list, or a sample of a long one
  task automatic read_back();
    int unsigned size = model.vertex_list.size();
    if (size <= 4096) for (int unsigned id = 0; id < size; id++) read_ids.push_back(id);
    else begin
      for (int unsigned id = 0; id < 64; id++) read_ids.push_back(id);
      for (int unsigned id = size - 64; id < size; id++) read_ids.push_back(id);
      repeat (2048) read_ids.push_back($urandom_range(size - 1));
    end
    wait_quiet();
  endtask

  // Check the counts at the end of a batch, then pulse batch_end, with a stop
  // before it as the engine gives after an error
  task automatic end_batch(bit stop_first = 0);
    reads_open = 0;
    wait_quiet();
    if (!model.stopped) begin
      read_back();
      if (int'(local_count) != model.vertex_list.size())
        model.fail($sformatf("local_count_o %0d, expected %0d", local_count,
                             model.vertex_list.size()));
      if (stash_inserts_seen != model.stash_inserts)
        model.fail($sformatf("stash_insert_o pulsed %0d times, expected %0d", stash_inserts_seen,
                             model.stash_inserts));
      if (!model.failed && lookups_seen != model.lookups)
        model.fail($sformatf("lookup_o pulsed %0d times, expected %0d", lookups_seen,
                             model.lookups));
    end
    $display("[%0d] %s: batch of epoch %0d ends, %0d local IDs, %0d lookups, %0d in the stash%s",
             cycle, model.test, model.epoch, model.vertex_list.size(), model.lookups,
             model.stash_inserts, model.stopped ? ", stopped" : model.failed ? ", failed" : "");
    if (stop_first) begin
      stop_request = 1;
      run_cycles(2);
      wait_quiet();
    end
    end_request = 1;
    step();
    while (batch_active) step();
    run_cycles(2);
  endtask

  // Check that the stimulus reached the error it was built for
  function automatic void expect_failed(string what);
    if (!model.failed) model.fail($sformatf("the bench expected %s, which the model did not reach", what));
  endfunction

  function automatic bit selected(string name);
    return only_test == "" || only_test == name;
  endfunction

  task automatic start_test(string name, longint budget);
    model.test = name;
    model.errors = 0;
    test_start = cycle;
    watchdog = budget;
    accepted_in_test = 0;
    hold_pct = 0;
    hold_max = 1;
    hold_left = 0;
    hold_forced = 0;
    read_pct = 0;
    ready_low_cycles = 0;
    offered_cycles = 0;
    open_accepts = 0;
    $display("[%0d] %s: start", cycle, name);
    reset_table();
    wait_sweep_end();
  endtask

  task automatic finish_test();
    wait_quiet();
    hold_pct = 0;
    hold_forced = 0;
    read_pct = 0;
    tests_run++;
    $display("[%0d] %s: %0d items accepted, %0d in %0d cycles offered outside a sweep, hold or stop",
             cycle, model.test, accepted_in_test, open_accepts, offered_cycles);
    $display("[%0d] %s: %0d cycles with key.ready low outside a sweep, hold or stop", cycle,
             model.test, ready_low_cycles);
    if (model.errors == 0) begin
      $display("PASS %s: %0d cycles", model.test, cycle - test_start);
    end else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", model.test, model.errors);
    end
  endtask

  // List the keys of the pair of a sub-table 0 bucket that holds the most keys
  function automatic void pair_keys(int unsigned bucket0, ref global_id_t keys[$]);
    global_id_t all[$];
    int unsigned counts[int unsigned];
    int unsigned best = 0;
    int unsigned best_count = 0;
    bucket_keys(0, bucket0, all);
    foreach (all[k]) begin
      int unsigned bucket1 = key_bucket(all[k], 1);
      counts[bucket1] = counts.exists(bucket1) ? counts[bucket1] + 1 : 1;
      if (counts[bucket1] > best_count) begin
        best = bucket1;
        best_count = counts[bucket1];
      end
    end
    keys.delete();
    foreach (all[k]) if (key_bucket(all[k], 1) == best) keys.push_back(all[k]);
  endfunction

  // Plan a fill of four random buckets of each sub-table
  function automatic void random_fill(ref global_id_t order[$], ref global_id_t spare[$]);
    int unsigned buckets0[4];
    int unsigned buckets1[4];
    for (int attempt = 0; attempt < 16; attempt++) begin
      int unsigned step0 = $urandom_range(Buckets / 4 - 1, 1);
      int unsigned step1 = $urandom_range(Buckets / 4 - 1, 1);
      int unsigned first0 = $urandom_range(Buckets - 1);
      int unsigned first1 = $urandom_range(Buckets - 1);
      foreach (buckets0[i]) begin
        buckets0[i] = (first0 + i * step0) % Buckets;
        buckets1[i] = (first1 + i * step1) % Buckets;
      end
      if (model.plan_fill(buckets0, buckets1, order, spare) && spare.size() >= 40) return;
    end
    model.fail("no fill plan found");
  endfunction

  // Tests

  task automatic test_same_key();
    global_id_t keys[$];
    global_id_t first;
    global_id_t second;
    if (!selected("same_key")) return;
    start_test("same_key", 40000);
    start_batch();

    // One new key in consecutive cycles, then two alternating
    first = random_key();
    repeat (12) offer_key(first);
    keys.push_back(first);
    first = random_key();
    second = random_key();
    repeat (6) begin
      offer_key(first);
      offer_key(second);
    end
    keys.push_back(first);
    keys.push_back(second);

    // Offer a new key again after 0 to 16 cycles of other traffic
    for (int gap = 0; gap <= MaxGap; gap++) begin
      first = random_key();
      keys.push_back(first);
      offer_key(first);
      for (int i = 0; i < gap; i++) begin
        case (i % 3)
          0: offer_idle(1);
          1: offer_empty();
          default: begin
            second = random_key();
            keys.push_back(second);
            offer_key(second);
          end
        endcase
      end
      offer_key(first);
    end
    end_batch();

    // Every key is new again in the next batch
    start_batch();
    offer_keys(keys);
    offer_keys(keys);
    end_batch();
    finish_test();
  endtask

  task automatic test_one_bucket();
    global_id_t pair[$];
    global_id_t keys[$];
    global_id_t mixed[$];
    if (!selected("one_bucket")) return;
    start_test("one_bucket", 40000);
    pair_keys($urandom_range(Buckets - 1), pair);
    $display("[%0d] %s: %0d keys of bucket pair %0d, %0d", cycle, model.test, pair.size(),
             key_bucket(pair[0], 0), key_bucket(pair[0], 1));
    start_batch();

    // Keys of one pair in consecutive cycles alternate between the sub-tables
    offer_keys(pair);
    keys = pair;
    shuffle_keys(keys);
    offer_keys(keys);

    // Keys of one bucket of each sub-table with their other bucket elsewhere
    bucket_keys(0, key_bucket(pair[0], 0), keys);
    shuffle_keys(keys);
    keys = keys[0:23];
    offer_keys(keys);
    mixed = keys;
    bucket_keys(1, key_bucket(pair[0], 1), keys);
    shuffle_keys(keys);
    keys = keys[0:23];
    offer_keys(keys);
    mixed = {mixed, keys, pair};
    shuffle_keys(mixed);
    offer_keys(mixed);
    end_batch();

    // The same with gaps, in another order
    start_batch();
    shuffle_keys(pair);
    foreach (pair[k]) begin
      offer_key(pair[k]);
      if (chance(50)) offer_idle($urandom_range(3, 1));
      else offer_key(pair[$urandom_range(k)]);
    end
    end_batch();
    finish_test();
  endtask

  task automatic test_spill();
    global_id_t order[$];
    global_id_t spare[$];
    global_id_t keys[$];
    if (!selected("spill")) return;
    start_test("spill", 40000);
    random_fill(order, spare);
    start_batch();

    // Fill eight buckets, then ten keys to the stash
    offer_keys(order);
    keys = spare[0:9];
    offer_keys(keys);
    keys = {order, keys};
    shuffle_keys(keys);
    offer_keys(keys);
    wait_quiet();
    if (model.stash_inserts != 10) model.fail($sformatf("plan put %0d keys in the stash", model.stash_inserts));
    end_batch();

    // The same with gaps, empty items and hits between the inserts
    start_batch();
    keys = {order, spare[0:12]};
    foreach (keys[k]) begin
      offer_key(keys[k]);
      case ($urandom_range(3))
        0: offer_idle($urandom_range(2, 1));
        1: offer_empty();
        2: offer_key(keys[$urandom_range(k)]);
        default: ;
      endcase
    end
    end_batch();
    finish_test();
  endtask

  task automatic test_overflow();
    global_id_t order[$];
    global_id_t spare[$];
    global_id_t keys[$];
    if (!selected("overflow")) return;
    start_test("overflow", 40000);
    random_fill(order, spare);

    // Sixteen keys fill the stash and the seventeenth overflows it
    start_batch();
    offer_keys(order);
    keys = spare[0:16];
    offer_keys(keys);
    repeat (20) begin
      if (chance(50)) offer_key(order[$urandom_range(order.size() - 1)]);
      else if (chance(50)) offer_key(random_key());
      else offer_empty();
    end
    wait_quiet();
    expect_failed("error 11");
    end_batch(1);

    // A new batch with the stash filled, and no error
    start_batch();
    keys = {order, spare[0:15]};
    offer_keys(keys);
    shuffle_keys(keys);
    offer_keys(keys);
    end_batch();

    // Overflow again, without a stop before batch_end
    start_batch();
    keys = {order, spare[16:32]};
    offer_keys(keys);
    offer_keys(order);
    wait_quiet();
    expect_failed("error 11");
    end_batch();

    start_batch();
    keys = {spare[0:20]};
    offer_keys(keys);
    offer_keys(keys);
    end_batch();
    finish_test();
  endtask

  task automatic test_capacity();
    global_id_t keys[$];
    global_id_t order[$];
    global_id_t spare[$];
    if (!selected("capacity")) return;
    start_test("capacity", 40000);
    repeat (25) keys.push_back(random_key());

    // Exactly the capacity, with hits at the capacity
    start_batch(24);
    for (int k = 0; k < 24; k++) begin
      offer_key(keys[k]);
      offer_key(keys[$urandom_range(k)]);
    end
    for (int k = 0; k < 24; k++) offer_key(keys[$urandom_range(23)]);
    end_batch();

    // One past the capacity
    start_batch(24);
    offer_keys(keys);
    for (int k = 0; k < 10; k++) offer_key(keys[$urandom_range(23)]);
    wait_quiet();
    expect_failed("error 9");
    end_batch(1);

    // Capacity 1
    start_batch(1);
    offer_key(keys[0]);
    offer_key(keys[0]);
    offer_empty();
    offer_key(keys[1]);
    offer_key(keys[0]);
    wait_quiet();
    expect_failed("error 9");
    end_batch();

    // A miss that meets the capacity and a full stash gets error 9
    random_fill(order, spare);
    start_batch(8 * BucketEntries + StashEntries);
    keys = {order, spare[0:16]};
    offer_keys(keys);
    wait_quiet();
    expect_failed("error 9");
    end_batch();

    // One more ID of room gives error 11 instead
    start_batch(8 * BucketEntries + StashEntries + 1);
    keys = {order, spare[0:16]};
    offer_keys(keys);
    wait_quiet();
    expect_failed("error 11");
    end_batch();
    finish_test();
  endtask

  task automatic test_stale();
    global_id_t order[$];
    global_id_t spare[$];
    global_id_t first[$];
    global_id_t keys[$];
    if (!selected("stale")) return;
    start_test("stale", 40000);
    random_fill(order, spare);

    // Batch 1 fills part of the buckets
    start_batch();
    first = order[0:47];
    offer_keys(first);
    end_batch();

    // Other keys of the same buckets, then batch 1's keys, which must miss
    start_batch();
    keys = order[48:95];
    offer_keys(keys);
    offer_keys(first);
    keys = {order[96:127], spare[0:7]};
    offer_keys(keys);
    keys = {order, spare[0:7]};
    shuffle_keys(keys);
    offer_keys(keys);
    end_batch();

    // And once more in a third batch
    start_batch();
    offer_keys(first);
    end_batch();
    finish_test();
  endtask

  task automatic test_epoch_wrap();
    global_id_t pair[$];
    global_id_t first[$];
    global_id_t keys[$];
    int unsigned sweeps;
    if (!selected("epoch_wrap")) return;
    start_test("epoch_wrap", 80000);
    pair_keys($urandom_range(Buckets - 1), pair);
    first = pair[0:11];

    // Wrap twice, the first time with error 9 in the batch of epoch 14 and a
    // stop in that of epoch 15. Batch 1 leaves entries of epoch 1 in one
    // bucket pair, and later batches keep out of it.
    for (int round = 0; round < 2; round++) begin
      for (int batch = round == 0 ? 1 : 2; batch <= EpochLast; batch++) begin
        start_batch(round == 0 && batch == EpochLast - 1 ? 10 : MaxVertices);
        if (model.epoch != batch) model.fail($sformatf("batch %0d has epoch %0d", batch, model.epoch));
        if (batch == 1) offer_keys(first);
        keys.delete();
        repeat (20) begin
          global_id_t key = random_key();
          if (key_bucket(key, 0) != key_bucket(pair[0], 0) &&
              key_bucket(key, 1) != key_bucket(pair[0], 1))
            keys.push_back(key);
        end
        offer_keys(keys);
        offer_keys(keys);
        if (round == 0 && batch == EpochLast) begin
          run_cycles(12);
          stop_request = 1;
        end
        end_batch();
      end

      // Start the next batch during the sweep, which takes epoch 1
      sweeps = sweeps_done;
      if (!sweep_pending && !sweep_running) model.fail("no sweep after the batch of epoch 15");
      start_batch();
      if (model.epoch != 1) model.fail($sformatf("batch after the sweep has epoch %0d", model.epoch));
      offer_keys(first);
      offer_keys(pair);
      end_batch();
      if (sweeps_done != sweeps + 1) model.fail("the sweep did not end before the batch did");
    end
    finish_test();
  endtask

  task automatic test_stop();
    global_id_t pair[$];
    global_id_t order[$];
    global_id_t spare[$];
    global_id_t keys[$];
    if (!selected("stop")) return;
    start_test("stop", 40000);
    random_fill(order, spare);
    pair_keys($urandom_range(Buckets - 1), pair);

    // Stop with items in flight, with items still offered after it
    start_batch();
    offer_keys(pair);
    wait_quiet();
    keys = order[0:63];
    offer_keys(keys);
    run_cycles(20);
    stop_request = 1;
    run_cycles(10);
    if (presenting == 0) model.fail("bench: no item offered after the stop");
    end_batch();

    // The next batch finds nothing of the stopped one
    start_batch();
    offer_keys(keys);
    offer_keys(pair);
    keys = {order, spare[0:15]};
    offer_keys(keys);
    end_batch();

    // A stop of three cycles during a sweep does not cut it short
    reset_table();
    start_batch();
    offer_keys(pair);
    run_cycles(300);
    stop_request = 3;
    run_cycles(20);
    end_batch();
    start_batch();
    offer_keys(pair);
    offer_keys(pair);
    end_batch();
    finish_test();
  endtask

  task automatic test_hold();
    global_id_t order[$];
    global_id_t spare[$];
    global_id_t keys[$];
    if (!selected("hold")) return;
    start_test("hold", 60000);
    random_fill(order, spare);

    // Random runs of hold_i
    hold_pct = 30;
    hold_max = 4;
    start_batch();
    keys = {order, spare[0:11]};
    offer_keys(keys);
    shuffle_keys(keys);
    offer_keys(keys);
    wait_quiet();

    // hold_i every other cycle
    hold_pct = 0;
    shuffle_keys(keys);
    offer_keys(keys);
    repeat (keys.size()) begin
      hold_forced = ~hold_forced;
      step();
    end
    hold_forced = 0;
    wait_quiet();

    // A long hold with items in flight
    offer_keys(keys);
    run_cycles(3);
    hold_forced = 1;
    run_cycles(40);
    hold_forced = 0;
    end_batch();

    // Hold across a batch with many new keys
    hold_pct = 50;
    hold_max = 8;
    start_batch();
    repeat (400) offer_key(random_key());
    end_batch();
    hold_pct = 0;
    finish_test();
  endtask

  // Random streams over several batches
  task automatic random_batch(int unsigned items, int unsigned batch_capacity,
                              int unsigned new_pct, int unsigned hot_pct, ref global_id_t hot[$],
                              ref global_id_t last[$], input bit stop_midway);
    int unsigned sent = 0;
    int unsigned stop_at = stop_midway ? $urandom_range(items - 1, items / 4) : items + 1;
    global_id_t batch_keys[$];
    start_batch(batch_capacity);
    while (sent < items) begin
      int unsigned pick = $urandom_range(99);
      if (offers.size() > 2) begin
        step();
        continue;
      end
      if (sent == stop_at) begin
        stop_request = 1;
        step();
        break;
      end
      if (model.failed && model.lookups > 0) begin
        // Offer items after the error, which must be dropped
        repeat (8) offer_key(random_key());
        break;
      end
      if (pick < 8) offer_idle($urandom_range(3, 1));
      else if (pick < 13) offer_empty();
      else begin
        global_id_t key;
        int unsigned source = $urandom_range(99);
        if (source < new_pct || batch_keys.size() == 0) key = random_key();
        else if (source < new_pct + hot_pct && hot.size() > 0) key = hot[$urandom_range(hot.size() - 1)];
        else if (source < new_pct + hot_pct + 5 && last.size() > 0) key = last[$urandom_range(last.size() - 1)];
        else key = batch_keys[$urandom_range(batch_keys.size() - 1)];
        if (!model.knows(key)) batch_keys.push_back(key);
        offer_key(key);
      end
      sent++;
      step();
    end
    end_batch();
    random_lookups += model.lookups;
    last = batch_keys;
  endtask

  task automatic test_random();
    global_id_t order[$];
    global_id_t spare[$];
    global_id_t hot[$];
    global_id_t last[$];
    longint lookups_before;
    if (!selected("random")) return;
    start_test("random", 200000);
    random_lookups = 0;
    random_fill(order, spare);
    read_pct = 20;
    lookups_before = checked_results;

    // Reach the largest capacity
    random_batch(21000, MaxVertices, 97, 0, hot, last, 0);
    if (model.vertex_list.size() != MaxVertices)
      model.fail($sformatf("bench: the large batch reached %0d local IDs", model.vertex_list.size()));
    hot = {order, spare[0:15]};

    // Mix in hot buckets, small capacities, hold_i and a stop
    hold_pct = 10;
    hold_max = 3;
    random_batch(2000, MaxVertices, 30, 40, hot, last, 0);
    random_batch(2000, $urandom_range(600, 200), 60, 10, hot, last, 0);
    hold_pct = 0;
    random_batch(1500, MaxVertices, 30, 20, hot, last, 1);
    random_batch(2000, MaxVertices, 40, 30, hot, last, 0);
    hold_pct = 20;
    hold_max = 2;
    random_batch(2000, $urandom_range(2000, 300), 70, 10, hot, last, 0);
    hold_pct = 0;
    $display("[%0d] %s: %0d results and %0d vertex list reads checked, %0d lookups", cycle,
             model.test, checked_results - lookups_before, checked_reads, random_lookups);
    if (random_lookups < 20000) model.fail($sformatf("bench: only %0d lookups", random_lookups));
    finish_test();
  endtask

  task automatic test_reset();
    global_id_t order[$];
    global_id_t spare[$];
    global_id_t keys[$];
    if (!selected("reset")) return;
    start_test("reset", 40000);
    random_fill(order, spare);

    // Reset with items in flight
    start_batch();
    offer_keys(order);
    run_cycles(80);
    reset_table(2);

    // Reset again partway through the sweep
    run_cycles(400);
    reset_table(3);

    // A batch waits through the sweep and looks up in its first cycles after it
    run_cycles(2);
    start_batch();
    if (model.epoch != 1) model.fail($sformatf("batch after the reset has epoch %0d", model.epoch));
    keys = {order, spare[0:15]};
    offer_keys(keys);
    shuffle_keys(keys);
    offer_keys(keys);
    end_batch();
    finish_test();
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", only_test)) only_test = "";
    model = new();
    cycle = 0;
    test_start = 0;
    watchdog = 10000;
    tests_run = 0;
    tests_failed = 0;
    latency = -1;
    in_reset = 1;
    batch_active = 0;
    presenting = 0;
    start_request = 0;
    end_request = 0;
    stop_request = 0;
    hold_pct = 0;
    hold_max = 1;
    hold_left = 0;
    hold_forced = 0;
    read_pct = 0;
    sweeps_done = 0;
    accepted_total = 0;
    offered_cycles = 0;
    checked_results = 0;
    checked_reads = 0;
    rst_n = 1'b0;
    batch_start = 1'b0;
    batch_end = 1'b0;
    stop = 1'b0;
    hold = 1'b0;
    capacity = vertex_count_t'(MaxVertices);
    key_bus.valid = 1'b0;
    vlist_bus.req_valid = 1'b0;
    $display("gna_subgraph_table_tb: start");

    test_same_key();
    test_one_bucket();
    test_spill();
    test_overflow();
    test_capacity();
    test_stale();
    test_epoch_wrap();
    test_stop();
    test_hold();
    test_random();
    test_reset();

    // Check the corners that a full run must reach
    if (only_test == "") begin
      automatic string corners[$] = '{
          "tie to sub-table 0",
          "insert into sub-table 1",
          "bucket filled",
          "stash insert",
          "stash filled",
          "hit in the stash",
          "hit in sub-table 1",
          "overflow",
          "vertex capacity",
          "vertex capacity reached",
          "capacity with the stash full",
          "data error DataRange",
          "data error DataRowPtr",
          "data error DataEdgeCap"
      };
      model.test = "corners";
      model.errors = 0;
      for (int distance = 1; distance <= latency + 1 && distance <= MaxGap; distance++) begin
        corners.push_back($sformatf("hit %0d cycles after the insert", distance));
        corners.push_back($sformatf("insert %0d cycles after one into the same bucket", distance));
      end
      foreach (corners[c]) begin
        $display("corner: %0d x %s", model.hit_count(corners[c]), corners[c]);
        if (model.hit_count(corners[c]) == 0) model.fail($sformatf("never reached: %s", corners[c]));
      end
      if (model.errors > 0) tests_failed++;
    end

    $display("gna_subgraph_table_tb: latency %0d, %0d items accepted, %0d results and %0d vertex list reads checked",
             latency, accepted_total, checked_results, checked_reads);
    if (tests_run == 0) begin
      $display("FAIL gna_subgraph_table_tb: no test ran");
      $fatal(1);
    end
    if (tests_failed == 0 && model.total_errors == 0) begin
      $display("PASS gna_subgraph_table_tb: %0d tests, %0d cycles", tests_run, cycle);
      $finish;
    end else begin
      $display("FAIL gna_subgraph_table_tb: %0d of %0d tests failed, %0d errors", tests_failed,
               tests_run, model.total_errors);
      $fatal(1);
    end
  end

endmodule
