// Subgraph write unit testbench

module gna_subgraph_write_tb;
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
  import gna_subgraph_write_tb_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned ProgressCycles = 20000;
  localparam int unsigned ErrorDelay = 8;
  localparam int unsigned StopDelay = 2;
  localparam int unsigned EdgeErrorWait = 64;
  localparam int unsigned IdleTimeout = 40000;
  localparam int unsigned MaxBurstBeats = 4;
  localparam longint TotalCycles = 3000000;

  // One accepted burst request
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    int unsigned beats_seen;
    int array_index;
    bit error;
    int unsigned number;
  } burst_t;

  typedef struct {
    beat_t data;
    strb_t strb;
    bit last;
  } beat_record_t;

  typedef struct {
    longint due;
    bit error;
    longint unsigned addr;
    int hop;
  } response_t;

  logic clk;
  logic rst_n;
  logic batch_start;
  batch_config_t batch_config;
  logic batch_finish;
  logic stop;
  logic hold;
  logic idle;
  logic edge_error;
  hop_t edge_error_hop;
  logic write_error;
  addr_t write_error_addr;
  hop_t write_error_hop;
  logic [MaxHops-1:0][EdgeCountWidth-1:0] hop_edges;

  gna_sg_local_if result_bus ();
  gna_wr_if wr_bus ();

  gna_subgraph_write dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .batch_start_i     (batch_start),
      .config_i          (batch_config),
      .batch_finish_i    (batch_finish),
      .stop_i            (stop),
      .result            (result_bus),
      .hold_o            (hold),
      .wr                (wr_bus),
      .idle_o            (idle),
      .edge_error_o      (edge_error),
      .edge_error_hop_o  (edge_error_hop),
      .write_error_o     (write_error),
      .write_error_addr_o(write_error_addr),
      .write_error_hop_o (write_error_hop),
      .hop_edges_o       (hop_edges)
  );

  // Test bookkeeping
  string test;
  string only_test;
  int errors;
  int total_errors;
  int tests_run;
  int tests_failed;
  longint cycle;
  longint test_start;
  longint watchdog;
  int unsigned hold_slack;
  bit verbose;
  longint unsigned cursor;
  int unsigned corner_hits[string];

  // Batch state
  batch_plan plan;
  bit batch_open;
  bit feeding;
  int unsigned next_result;
  int unsigned results_taken;
  int unsigned cut;
  bit start_request;
  bit finish_request;
  bit stop_request;
  longint finish_edge;
  longint stop_edge;
  longint freeze_edge;
  longint first_result_edge;
  bit idle_open_reported;
  int unsigned edge_errors_seen;
  longint edge_error_edge;
  int unsigned write_errors_seen;
  longint write_error_edge;

  // Driver settings
  int unsigned valid_pct;
  int unsigned req_ready_pct;
  int unsigned data_ready_pct;
  int unsigned rsp_min;
  int unsigned rsp_max;
  longint error_burst;
  int error_array;
  longint unsigned error_offset;

  // Hold state
  bit hold_seen;
  longint hold_rise_edge;
  int unsigned taken_in_hold;
  int unsigned hold_rises;

  // Memory model state
  burst_t pending[$];
  beat_record_t beats[$];
  response_t responses[$];
  longint requests_accepted;
  longint responses_sent;
  longint last_due;
  bit req_waiting;
  longint req_first_edge;
  addr_t req_held_addr;
  logic [ReqBeatsWidth-1:0] req_held_beats;
  bit error_response_due;
  longint error_response_edge;
  longint unsigned error_response_addr;
  int error_response_hop;
  byte unsigned image[longint unsigned];
  longint bytes_checked;
  int unsigned batch_bursts;
  int unsigned batch_beats;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(string message);
    errors++;
    total_errors++;
    if (errors <= MaxErrors) $display("ERROR %s: %s", test, message);
  endfunction

  function automatic void hit(string corner);
    if (corner_hits.exists(corner)) corner_hits[corner]++;
    else corner_hits[corner] = 1;
  endfunction

  function automatic bit selected(string name);
    return only_test == "" || only_test == name;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  function automatic longint outstanding();
    return requests_accepted - responses_sent;
  endfunction

  // Find the array whose capacity, rounded up to whole beats, holds an address
  function automatic int find_array(longint unsigned addr);
    if (plan == null) return -1;
    foreach (plan.arrays[a])
      if (addr >= plan.arrays[a].base && addr < plan.arrays[a].region_end()) return a;
    return -1;
  endfunction

  // Check one data beat against the model and record its bytes
  function automatic void check_beat(ref burst_t burst, input beat_record_t beat);
    longint unsigned addr = burst.addr + BeatBytes * burst.beats_seen;
    int a;
    out_array array;
    int unsigned bad = 0;
    string first_bad = "";

    batch_beats++;
    if (verbose)
      $display("[%0d] beat at %010h strobes %016h data %0128h", cycle, addr, beat.strb, beat.data);
    if (beat.last !== (burst.beats_seen + 1 == burst.beats))
      fail($sformatf("beat %0d of the burst at %010h has data_last %b", burst.beats_seen,
                     burst.addr, beat.last));
    if (beat.strb == '0) fail($sformatf("beat at %010h has no strobes", addr));
    a = find_array(addr);
    if (a < 0) begin
      if (beat.strb != '0)
        fail($sformatf("beat at %010h (strobes %016h) lies outside every array", addr, beat.strb));
      return;
    end
    array = plan.arrays[a];
    if (burst.array_index < 0) burst.array_index = a;
    else if (burst.array_index != a)
      fail($sformatf("burst at %010h reaches %s and %s", burst.addr,
                     plan.arrays[burst.array_index].name, array.name));
    if (array.any_beat && addr <= array.last_beat)
      fail($sformatf("beat at %010h of %s comes after the beat at %010h", addr, array.name,
                     array.last_beat));
    array.any_beat = 1;
    array.last_beat = addr;
    array.beats++;
    if (beat.strb != '1 && addr + BeatBytes < array.base + array.data.size())
      fail($sformatf("partial beat at %010h (strobes %016h) of %s, which ends at %010h", addr,
                     beat.strb, array.name, array.base + array.data.size()));

    // Compare every strobed byte with the model
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      longint unsigned byte_addr = addr + i;
      longint unsigned offset = byte_addr - array.base;
      byte unsigned value = beat.data[8*i+:8];
      string problem = "";
      if (!beat.strb[i]) continue;
      bytes_checked++;
      if (image.exists(byte_addr)) problem = "written twice";
      else if (offset >= array.capacity_bytes) problem = "past the capacity";
      else if (offset >= array.data.size()) problem = "past the array's end";
      else if (array.producer[offset] >= cut)
        problem = $sformatf("belongs to result %0d, at or after the cut at %0d",
                            array.producer[offset], cut);
      else if (value != array.data[offset])
        problem = $sformatf("is %02h, expected %02h", value, array.data[offset]);
      image[byte_addr] = value;
      if (problem != "") begin
        if (bad == 0)
          first_bad = $sformatf("byte %0d of %s at %010h %s", offset, array.name, byte_addr,
                                problem);
        bad++;
      end
    end
    if (bad > 0) fail($sformatf("%s (%0d bad bytes in the beat)", first_bad, bad));
  endfunction

  // Hop that the error report of a burst must name
  function automatic int burst_hop(burst_t burst);
    out_array array;
    longint unsigned offset;
    if (plan == null || burst.array_index < 0) return -1;
    array = plan.arrays[burst.array_index];
    if (array.hop >= 0) return array.hop;
    offset = burst.addr - array.base;
    if (offset >= array.producer.size()) return -1;
    return plan.results[array.producer[offset]].hop;
  endfunction

  // Pair accepted beats with accepted requests, then queue the response
  task automatic pair_beats();
    while (beats.size() > 0 && pending.size() > 0) begin
      beat_record_t beat = beats.pop_front();
      burst_t burst = pending[0];
      check_beat(burst, beat);
      burst.beats_seen++;
      pending[0] = burst;
      if (burst.beats_seen == burst.beats) begin
        response_t response;
        void'(pending.pop_front());
        response.due = cycle + pick(rsp_min, rsp_max);
        if (response.due <= last_due) response.due = last_due + 1;
        last_due = response.due;
        response.error = burst.error;
        response.addr = burst.addr;
        response.hop = burst_hop(burst);
        responses.push_back(response);
      end
    end
  endtask

  task automatic accept_request();
    burst_t burst;
    burst.addr = longint'(wr_bus.req_addr);
    burst.beats = int'(wr_bus.req_beats_m1) + 1;
    burst.beats_seen = 0;
    burst.array_index = -1;
    burst.number = requests_accepted;
    burst.error = longint'(requests_accepted) == error_burst;
    if (error_array >= 0 && find_array(burst.addr) == error_array
        && burst.addr + BeatBytes * burst.beats > plan.arrays[error_array].base + error_offset) begin
      burst.error = 1;
      error_array = -1;
    end
    requests_accepted++;
    batch_bursts++;
    if (!batch_open) fail($sformatf("burst at %010h requested outside a batch", burst.addr));
    if (burst.addr % BeatBytes != 0) fail($sformatf("burst address %010h not beat aligned", burst.addr));
    if (burst.beats > MaxBurstBeats)
      fail($sformatf("burst at %010h of %0d beats", burst.addr, burst.beats));
    if (burst.addr / PageBytes != (burst.addr + BeatBytes * burst.beats - 1) / PageBytes)
      fail($sformatf("burst at %010h of %0d beats crosses a 4 KiB boundary", burst.addr,
                     burst.beats));
    // A request already waiting when the stop or edge error came may still be
    // taken, because a request is never withdrawn
    if (freeze_edge >= 0 && req_first_edge > freeze_edge)
      fail($sformatf("burst at %010h first requested in cycle %0d, after the stop or error of cycle %0d",
                     burst.addr, req_first_edge, freeze_edge));
    if (burst.error) hit("error response");
    hit($sformatf("burst of %0d beats", burst.beats));
    pending.push_back(burst);
  endtask

  task automatic monitor();
    if (rst_n !== 1'b1) return;

    // Count results taken since hold_o rose
    if (hold === 1'b1 && !hold_seen) begin
      hold_rise_edge = cycle;
      taken_in_hold = 0;
      hold_rises++;
      if (batch_open) hit("hold_o raised");
    end
    hold_seen = hold === 1'b1;
    if (result_bus.valid === 1'b1) begin
      if (verbose)
        $display("[%0d] result %0d: hop %0d has_key %b key %06h local %0d fresh %b row_last %b weight %02h",
                 cycle, results_taken, result_bus.hop, result_bus.has_key, result_bus.key,
                 result_bus.local_id, result_bus.fresh, result_bus.row_last, result_bus.weight);
      results_taken++;
      if (first_result_edge < 0) first_result_edge = cycle;
      if (hold_seen) begin
        taken_in_hold++;
        if (taken_in_hold == hold_slack) hit("HoldSlack results taken under hold_o");
        if (taken_in_hold > hold_slack)
          fail($sformatf("bench gave %0d results after hold_o rose in cycle %0d", taken_in_hold,
                         hold_rise_edge));
      end
    end

    // Burst requests, held until taken
    if (wr_bus.req_valid === 1'b1) begin
      if (!req_waiting) begin
        req_first_edge = cycle;
        req_held_addr = wr_bus.req_addr;
        req_held_beats = wr_bus.req_beats_m1;
      end else if (wr_bus.req_addr !== req_held_addr || wr_bus.req_beats_m1 !== req_held_beats)
        fail($sformatf("request changed from %010h to %010h while waiting in cycle %0d",
                       req_held_addr, wr_bus.req_addr, cycle));
      if (wr_bus.req_ready === 1'b1) begin
        accept_request();
        req_waiting = 0;
      end else req_waiting = 1;
    end else begin
      if (req_waiting) fail($sformatf("req_valid withdrawn in cycle %0d before req_ready", cycle));
      if (wr_bus.req_valid !== 1'b0) fail($sformatf("req_valid is %b in cycle %0d", wr_bus.req_valid, cycle));
      req_waiting = 0;
    end

    // Data beats
    if (wr_bus.data_valid === 1'b1 && wr_bus.data_ready === 1'b1) begin
      beat_record_t beat;
      beat.data = wr_bus.data;
      beat.strb = wr_bus.strb;
      beat.last = wr_bus.data_last === 1'b1;
      beats.push_back(beat);
    end else if (wr_bus.data_valid !== 1'b1 && wr_bus.data_valid !== 1'b0)
      fail($sformatf("data_valid is %b in cycle %0d", wr_bus.data_valid, cycle));
    pair_beats();

    // Edge capacity errors
    if (edge_error === 1'b1) begin
      edge_errors_seen++;
      if (plan == null || plan.edge_error_index < 0)
        fail($sformatf("edge_error_o in cycle %0d with no entry past a capacity", cycle));
      else if (edge_errors_seen > 1) fail($sformatf("edge_error_o again in cycle %0d", cycle));
      else begin
        if (edge_error_hop !== hop_t'(plan.edge_error_hop))
          fail($sformatf("edge_error_hop_o %0d, expected %0d", edge_error_hop, plan.edge_error_hop));
        if (next_result <= plan.edge_error_index)
          fail($sformatf("edge_error_o in cycle %0d before result %0d was given", cycle,
                         plan.edge_error_index));
        edge_error_edge = cycle;
        if (freeze_edge < 0 || freeze_edge > cycle) freeze_edge = cycle;
      end
    end else if (edge_error !== 1'b0) fail($sformatf("edge_error_o is %b in cycle %0d", edge_error, cycle));

    // Write errors
    if (write_error === 1'b1) begin
      write_errors_seen++;
      if (!error_response_due)
        fail($sformatf("write_error_o in cycle %0d with no error response", cycle));
      else begin
        if (longint'(write_error_addr) != error_response_addr)
          fail($sformatf("write_error_addr_o %010h, expected %010h", write_error_addr,
                         error_response_addr));
        if (error_response_hop < 0)
          fail($sformatf("bench: no hop known for the failed burst at %010h", error_response_addr));
        else if (write_error_hop !== hop_t'(error_response_hop))
          fail($sformatf("write_error_hop_o %0d, expected %0d for the burst at %010h",
                         write_error_hop, error_response_hop, error_response_addr));
        else hit($sformatf("write error in hop %0d", error_response_hop));
        write_error_edge = cycle;
        error_response_due = 0;
      end
    end else if (write_error !== 1'b0) fail($sformatf("write_error_o is %b in cycle %0d", write_error, cycle));
    if (error_response_due && cycle > error_response_edge + ErrorDelay) begin
      fail($sformatf("no write_error_o within %0d cycles of the error response in cycle %0d",
                     ErrorDelay, error_response_edge));
      error_response_due = 0;
    end

    // Idle only when nothing is open or outstanding
    if (idle === 1'b1) begin
      if (outstanding() > 0 || pending.size() > 0 || beats.size() > 0)
        fail($sformatf("idle_o high in cycle %0d with %0d bursts unanswered", cycle, outstanding()));
      if (wr_bus.req_valid === 1'b1 || wr_bus.data_valid === 1'b1)
        fail($sformatf("idle_o high in cycle %0d with a request or beat presented", cycle));
      if (batch_open && first_result_edge >= 0 && cycle > first_result_edge + 2 && finish_edge < 0 &&
          stop_edge < 0 && edge_error_edge < 0 && write_error_edge < 0 && !error_response_due &&
          !idle_open_reported) begin
        fail($sformatf("idle_o high in cycle %0d with the arrays open", cycle));
        idle_open_reported = 1;
      end
    end else if (idle !== 1'b0) fail($sformatf("idle_o is %b in cycle %0d", idle, cycle));
  endtask

  task automatic drive();
    bit offer;
    result_t item;

    batch_start <= start_request;
    batch_finish <= finish_request;
    stop <= stop_request;
    if (finish_request) finish_edge = cycle;
    if (stop_request) begin
      // The memory interface drops the bursts of a stopped batch that it has
      // not issued, and answers none of them
      responses.delete();
      requests_accepted = responses_sent;
      stop_edge = cycle;
      if (next_result < cut) cut = next_result;
      if (freeze_edge < 0 || freeze_edge > cycle + 1) freeze_edge = cycle + 1;
    end
    start_request = 0;
    finish_request = 0;
    stop_request = 0;

    // Offer a result unless hold_o has been high for HoldSlack cycles
    offer = feeding && plan != null && next_result < plan.results.size() && $urandom_range(99) < valid_pct;
    if (hold_seen && cycle - hold_rise_edge + 1 >= hold_slack) offer = 0;
    item = random_result(hop_t'($urandom()));
    if (offer) begin
      item = plan.results[next_result];
      next_result++;
    end
    result_bus.valid <= offer;
    result_bus.has_key <= item.has_key;
    result_bus.key <= item.key;
    result_bus.local_id <= item.local_id;
    result_bus.fresh <= item.fresh;
    result_bus.status <= item.status;
    result_bus.row_last <= item.row_last;
    result_bus.hop <= item.hop;
    result_bus.weight <= item.weight;
    result_bus.position <= item.position;
    result_bus.data_err <= item.data_err;
    if (offer && item.data_err != DataOk) hit("result with a data error");

    // Memory side: random back-pressure and in-order responses
    wr_bus.req_ready <= $urandom_range(99) < req_ready_pct;
    wr_bus.data_ready <= $urandom_range(99) < data_ready_pct;
    if (responses.size() > 0 && responses[0].due <= cycle) begin
      response_t response = responses.pop_front();
      wr_bus.rsp_valid <= 1'b1;
      wr_bus.rsp_err <= response.error;
      responses_sent++;
      if (response.error) begin
        error_response_due = 1;
        error_response_edge = cycle + 1;
        error_response_addr = response.addr;
        error_response_hop = response.hop;
      end
    end else begin
      wr_bus.rsp_valid <= 1'b0;
      wr_bus.rsp_err <= 1'($urandom());
    end
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle - test_start > watchdog || cycle > TotalCycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", cycle - test_start));
      $display("FAIL %s", test);
      $display("FAIL gna_subgraph_write_tb: watchdog");
      $fatal(1);
    end
    if ((cycle - test_start) % longint'(ProgressCycles) == 0)
      $display("[%0d] %s: %0d results given, %0d bursts, %0d bytes checked", cycle, test,
               results_taken, requests_accepted, bytes_checked);
    monitor();
    drive();
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) step();
  endtask

  // Reset the unit and the memory model
  task automatic reset_unit();
    rst_n <= 1'b0;
    run_cycles(ResetCycles);
    pending.delete();
    beats.delete();
    responses.delete();
    requests_accepted = 0;
    responses_sent = 0;
    last_due = 0;
    req_waiting = 0;
    error_response_due = 0;
    error_burst = -1;
    error_array = -1;
    hold_seen = 0;
    batch_open = 0;
    feeding = 0;
    start_request = 0;
    finish_request = 0;
    stop_request = 0;
    plan = null;
    rst_n <= 1'b1;
    step();
  endtask

  task automatic start_test(string name, longint budget);
    test = name;
    errors = 0;
    test_start = cycle;
    watchdog = budget;
    valid_pct = 80;
    req_ready_pct = 70;
    data_ready_pct = 80;
    rsp_min = 1;
    rsp_max = 20;
    $display("[%0d] %s: start", cycle, name);
    reset_unit();
  endtask

  task automatic finish_test();
    tests_run++;
    if (errors == 0) $display("PASS %s: %0d cycles", test, cycle - test_start);
    else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", test, errors);
    end
  endtask

  task automatic wait_idle(string where);
    int unsigned waited = 0;
    while (idle !== 1'b1 || outstanding() > 0) begin
      step();
      waited++;
      if (waited > IdleTimeout) begin
        fail($sformatf("idle_o still low %0d cycles %s, with %0d bursts unanswered, req_valid %b, data_valid %b, hold_o %b",
                       waited, where, outstanding(), wr_bus.req_valid, wr_bus.data_valid, hold));
        return;
      end
    end
  endtask

  // Request a stop, as the command unit does after an error
  task automatic request_stop();
    stop_request = 1;
    feeding = 0;
    step();
  endtask

  // Run one batch from its start to idle_o, with an optional stop after
  // stop_at results, then check the memory image and the status outputs
  task automatic run_batch(batch_plan batch, int stop_at = -1);
    longint unsigned missing_addr;
    int unsigned missing;
    longint last_offer;
    bit complete;

    if (batch.model_error != "") begin
      fail($sformatf("model rejects the stream: %s", batch.model_error));
      return;
    end
    feeding = 0;
    wait_idle("before the batch");
    plan = batch;
    image.delete();
    next_result = 0;
    results_taken = 0;
    cut = batch.edge_error_index >= 0 ? batch.edge_error_index : batch.results.size();
    finish_edge = -1;
    stop_edge = -1;
    freeze_edge = -1;
    first_result_edge = -1;
    idle_open_reported = 0;
    edge_errors_seen = 0;
    edge_error_edge = -1;
    write_errors_seen = 0;
    write_error_edge = -1;
    batch_bursts = 0;
    batch_beats = 0;
    $display("[%0d] %s: batch of %s", cycle, test, batch.summary());
    if (verbose)
      foreach (batch.arrays[a])
        $display("[%0d] %s: %s at %010h, %0d of %0d bytes", cycle, test, batch.arrays[a].name,
                 batch.arrays[a].base, batch.arrays[a].data.size(), batch.arrays[a].capacity_bytes);

    batch_config <= batch.cfg;
    start_request = 1;
    step();
    batch_open = 1;
    run_cycles(pick(1, 4));
    feeding = 1;

    // Give the results, and stop after an error or at stop_at
    last_offer = -1;
    forever begin
      step();
      if (next_result == batch.results.size() && last_offer < 0) last_offer = cycle;
      if (stop_at >= 0 && next_result >= stop_at) begin
        request_stop();
        break;
      end
      if (edge_error_edge >= 0 && cycle >= edge_error_edge + StopDelay) begin
        request_stop();
        break;
      end
      if (write_error_edge >= 0 && cycle >= write_error_edge + StopDelay) begin
        request_stop();
        break;
      end
      if (last_offer >= 0 && batch.edge_error_index < 0) break;
      if (last_offer >= 0 && cycle > last_offer + EdgeErrorWait) begin
        fail($sformatf("no edge_error_o within %0d cycles of the last result", EdgeErrorWait));
        request_stop();
        break;
      end
    end
    feeding = 0;
    complete = stop_edge < 0;
    if (complete) begin
      run_cycles(pick(1, 4));
      finish_request = 1;
      step();
    end
    step();
    wait_idle(complete ? "after the batch finish" : "after the stop");
    run_cycles(2);

    // An error response after the finish still ends the batch short
    if (write_errors_seen > 0) complete = 0;

    // Every burst must be whole and answered
    if (pending.size() > 0 || beats.size() > 0)
      fail($sformatf("%0d bursts short of data and %0d beats without a burst at idle_o",
                     pending.size(), beats.size()));

    // Check the status outputs and, for a finished batch, every byte
    if (batch.edge_error_index >= 0 && edge_errors_seen != 1)
      fail($sformatf("edge_error_o pulsed %0d times, expected once", edge_errors_seen));
    if (batch.edge_error_index < 0 && complete) begin
      foreach (batch.arrays[a]) begin
        out_array array = batch.arrays[a];
        missing = 0;
        for (int unsigned offset = 0; offset < array.data.size(); offset++)
          if (!image.exists(array.base + offset)) begin
            if (missing == 0) missing_addr = array.base + offset;
            missing++;
          end
        if (missing > 0)
          fail($sformatf("%0d of %0d bytes of %s never written, the first at %010h", missing,
                         array.data.size(), array.name, missing_addr));
        if (array.data.size() > 0) hit($sformatf("%s %s", array.entry_bytes == 1 ? "weights end" : "array ends",
                                                 array.data.size() % BeatBytes == 0 ?
                                                 "on a beat edge" : "mid-beat"));
        if (array.data.size() > 0 &&
            array.base / PageBytes != (array.base + array.data.size() - 1) / PageBytes)
          hit("array across a 4 KiB boundary");
      end
      for (int unsigned h = 1; h <= MaxHops; h++) begin
        longint expected = h <= batch.hops ? batch.edges[h] : 0;
        if (longint'(hop_edges[h-1]) != expected)
          fail($sformatf("hop_edges_o of hop %0d is %0d, expected %0d", h, hop_edges[h-1], expected));
      end
    end
    $display("[%0d] %s: batch %s, %0d of %0d results given, %0d bursts of %0d beats, hold_o rose %0d times",
             cycle, test, complete ? "finished" : $sformatf("stopped at result %0d", cut),
             next_result, batch.results.size(), batch_bursts, batch_beats, hold_rises);
    batch_open = 0;
    plan = null;
  endtask

  // Options of a small batch of a given number of hops
  function automatic batch_options_t random_options(int unsigned hops, int unsigned budget = 400);
    batch_options_t options;
    int unsigned rows;
    options.hops = hops;
    options.weights = 1'($urandom());
    options.seeds = pick(1, 48);
    options.distinct = $urandom_range(1) ? options.seeds : pick(1, options.seeds);
    rows = options.distinct;
    for (int unsigned h = 0; h < MaxHops; h++) begin
      int unsigned average = pick(0, 10);
      int unsigned edges = rows * average + pick(0, rows);
      if (edges > MaxDegree * rows) edges = MaxDegree * rows;
      if (edges > 2000) edges = 2000;
      options.edges[h] = edges;
      options.new_vertices[h] = pick(0, edges / 2);
      if (rows + options.new_vertices[h] > budget)
        options.new_vertices[h] = rows < budget ? budget - rows : 0;
      rows += options.new_vertices[h];
      options.edge_spare[h] = $urandom_range(2) == 0 ? 0 : pick(0, 100);
    end
    options.zero_rows = $urandom_range(99) < 30;
    options.full_row = $urandom_range(99) < 40;
    options.vertex_spare = $urandom_range(1) ? 0 : pick(0, 40);
    options.page_end = $urandom_range(99) < 20;
    return options;
  endfunction

  function automatic batch_plan new_batch(batch_options_t options);
    return make_batch(options, cursor);
  endfunction

  // Tests
  task automatic test_hops(string name, int unsigned hops);
    batch_options_t options;
    if (!selected(name)) return;
    start_test(name, 200000);
    for (int unsigned b = 0; b < 3; b++) begin
      options = random_options(hops);
      options.weights = b != 1;
      run_batch(new_batch(options));
    end
    finish_test();
  endtask

  task automatic test_seed_map();
    batch_options_t options;
    if (!selected("seed_map")) return;
    start_test("seed_map", 200000);
    options = random_options(1);
    options.seeds = 300;
    options.distinct = 40;
    options.edges = '{60, 0, 0};
    run_batch(new_batch(options));
    options = random_options(1);
    options.seeds = 64;
    options.distinct = 1;
    run_batch(new_batch(options));
    options = random_options(1);
    options.seeds = 1;
    options.distinct = 1;
    run_batch(new_batch(options));
    finish_test();
  endtask

  task automatic test_empty_rows();
    batch_options_t options;
    if (!selected("empty_rows")) return;
    start_test("empty_rows", 200000);
    options = random_options(3);
    options.zero_rows = 1;
    options.distinct = pick(4, options.seeds > 4 ? options.seeds : 4);
    options.seeds = options.distinct;
    run_batch(new_batch(options));

    // A hop of empty rows only writes row pointers
    options = random_options(2);
    options.zero_rows = 1;
    options.edges[1] = 0;
    options.new_vertices[1] = 0;
    run_batch(new_batch(options));
    finish_test();
  endtask

  task automatic test_capacity();
    batch_options_t options;
    batch_plan batch;
    if (!selected("capacity")) return;
    start_test("capacity", 200000);

    // Every capacity reached exactly: hop 2 adds no vertex, so it has C + 1 row pointers
    options = random_options(2);
    options.weights = 1;
    options.zero_rows = 0;
    options.seeds = 16;
    options.distinct = 16;
    options.edges = '{pick(40, 200), pick(40, 200), 0};
    options.new_vertices = '{pick(5, 30), 0, 0};
    options.vertex_spare = 0;
    options.edge_spare = '{0, 0, 0};
    batch = new_batch(options);
    if (batch.vertices[1] != batch.cfg.vertex_capacity)
      fail($sformatf("bench: hop 1 ends with %0d vertices, capacity %0d", batch.vertices[1],
                     batch.cfg.vertex_capacity));
    run_batch(batch);

    // One entry past the edge capacity of the last hop, at its last edge
    options.edge_spare = '{0, -1, 0};
    batch = new_batch(options);
    run_batch(batch);

    // Past the capacity in the middle of hop 1, and at its first edge
    options = random_options(2);
    options.weights = 1;
    options.zero_rows = 0;
    options.seeds = 16;
    options.distinct = 16;
    options.edges = '{pick(100, 300), pick(40, 200), 0};
    options.edge_spare = '{-50, 0, 0};
    run_batch(new_batch(options));
    options.edge_spare = '{-int'(options.edges[0]), 0, 0};
    run_batch(new_batch(options));
    finish_test();
  endtask

  task automatic test_beat_edges();
    batch_options_t options;
    if (!selected("beat_edges")) return;
    start_test("beat_edges", 200000);

    // Every array ends on a beat edge
    options = random_options(1);
    options.weights = 1;
    options.zero_rows = 0;
    options.full_row = 0;
    options.seeds = 16;
    options.distinct = 15;
    options.edges[0] = 64;
    options.new_vertices[0] = 17;
    options.vertex_spare = 0;
    options.edge_spare = '{0, 0, 0};
    run_batch(new_batch(options));

    // Every array ends mid-beat
    options.seeds = 17;
    options.distinct = 13;
    options.edges[0] = 65;
    options.new_vertices[0] = 6;
    options.vertex_spare = 3;
    options.edge_spare = '{7, 0, 0};
    run_batch(new_batch(options));

    // Arrays of less than one beat
    options = random_options(2);
    options.weights = 1;
    options.seeds = 3;
    options.distinct = 2;
    options.edges = '{5, 7, 0};
    options.new_vertices = '{1, 2, 0};
    run_batch(new_batch(options));
    finish_test();
  endtask

  task automatic test_cross_4k();
    batch_options_t options;
    if (!selected("cross_4k")) return;
    start_test("cross_4k", 300000);
    for (int unsigned b = 0; b < 2; b++) begin
      options = random_options(2);
      options.weights = 1;
      options.seeds = 200;
      options.distinct = 150;
      options.edges = '{pick(800, 1500), pick(800, 2000), 0};
      options.new_vertices = '{200, 100, 0};
      options.page_end = 1;
      run_batch(new_batch(options));
    end
    finish_test();
  endtask

  task automatic test_backpressure();
    batch_options_t options;
    if (!selected("backpressure")) return;
    start_test("backpressure", 600000);
    valid_pct = 100;
    req_ready_pct = 8;
    data_ready_pct = 12;
    rsp_min = 30;
    rsp_max = 150;
    for (int unsigned b = 0; b < 2; b++) begin
      options = random_options(2, 200);
      options.weights = 1;
      options.seeds = 40;
      options.distinct = 30;
      options.edges = '{pick(300, 600), pick(300, 600), 0};
      run_batch(new_batch(options));
    end
    finish_test();
  endtask

  task automatic test_stop();
    batch_options_t options;
    batch_plan batch;
    if (!selected("stop")) return;
    start_test("stop", 400000);
    for (int unsigned b = 0; b < 2; b++) begin
      if (b == 1) begin
        req_ready_pct = 15;
        data_ready_pct = 20;
        rsp_min = 10;
        rsp_max = 80;
      end
      options = random_options(3);
      options.weights = 1;
      options.seeds = 32;
      options.edges = '{pick(200, 400), pick(200, 400), pick(200, 400)};
      batch = new_batch(options);
      run_batch(batch, pick(batch.results.size() * 2 / 5, batch.results.size() * 3 / 5));
      hit("stop in mid-batch");

      // The next batch runs in full
      run_batch(new_batch(random_options(2)));
    end
    finish_test();
  endtask

  // Run a batch in which the burst that holds one entry of an array fails
  task automatic error_on_array(batch_options_t options, string name, int unsigned entry);
    batch_plan batch = new_batch(options);
    error_array = -1;
    foreach (batch.arrays[a])
      if (batch.arrays[a].name == name) error_array = a;
    if (error_array < 0 || entry * batch.arrays[error_array].entry_bytes
                           >= batch.arrays[error_array].data.size()) begin
      fail($sformatf("bench: %s has no entry %0d", name, entry));
      error_array = -1;
      return;
    end
    error_offset = longint'(entry) * batch.arrays[error_array].entry_bytes;
    run_batch(batch);
    if (write_errors_seen != 1)
      fail($sformatf("write_error_o pulsed %0d times for %s, expected once", write_errors_seen, name));
    error_array = -1;
  endtask

  task automatic test_write_error();
    batch_options_t options;
    batch_plan batch;
    if (!selected("write_error")) return;
    start_test("write_error", 800000);
    options = random_options(2);
    options.weights = 1;
    options.seeds = 48;
    options.distinct = 40;
    options.edges = '{pick(400, 800), pick(400, 800), 0};
    error_burst = requests_accepted + pick(3, 8);
    run_batch(new_batch(options));
    if (write_errors_seen != 1)
      fail($sformatf("write_error_o pulsed %0d times, expected once", write_errors_seen));
    error_burst = -1;

    // Bursts of each hop's arrays, and vertex list bursts that begin with an
    // entry assigned in hop 1 or hop 2
    options = random_options(3);
    options.weights = 1;
    options.seeds = 40;
    options.distinct = 40;
    options.edges = '{pick(400, 600), pick(400, 600), pick(400, 600)};
    options.new_vertices = '{100, 100, 60};
    options.vertex_spare = 0;
    options.edge_spare = '{20, 20, 20};
    error_on_array(options, "seed map", pick(0, 20));
    error_on_array(options, "vertex list", 48 + 16 * pick(0, 4));
    error_on_array(options, "vertex list", 144 + 16 * pick(0, 5));
    error_on_array(options, "row pointers of hop 1", pick(0, 30));
    error_on_array(options, "column indices of hop 2", pick(0, 300));
    error_on_array(options, "edge weights of hop 3", pick(0, 300));
    error_on_array(options, "row pointers of hop 3", pick(0, 200));

    // The next batch runs in full
    run_batch(new_batch(random_options(2)));
    finish_test();
  endtask

  task automatic test_data_error();
    batch_options_t options;
    if (!selected("data_error")) return;
    start_test("data_error", 600000);
    for (int unsigned b = 0; b < 4; b++) begin
      options = random_options(pick(1, MaxHops));
      options.zero_rows = b[0];
      options.data_err_pct = b == 3 ? 40 : pick(2, 15);
      run_batch(new_batch(options));
    end
    finish_test();
  endtask

  task automatic test_random();
    batch_options_t options;
    int unsigned batches = 24;
    if (!selected("random")) return;
    start_test("random", 1000000);
    void'($value$plusargs("batches=%d", batches));
    for (int unsigned b = 0; b < batches; b++) begin
      valid_pct = pick(30, 100);
      req_ready_pct = pick(10, 100);
      data_ready_pct = pick(10, 100);
      rsp_min = pick(1, 10);
      rsp_max = rsp_min + pick(0, 100);
      options = random_options(pick(1, MaxHops));
      run_batch(new_batch(options));
    end
    finish_test();
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", only_test)) only_test = "";
    verbose = $test$plusargs("verbose");
    hold_slack = dut.HoldSlack;
    cycle = 0;
    test_start = 0;
    watchdog = 10000;
    tests_run = 0;
    tests_failed = 0;
    total_errors = 0;
    hold_rises = 0;
    bytes_checked = 0;
    cursor = longint'($urandom_range(1 << 20)) << 16;
    rst_n = 1'b0;
    batch_start = 1'b0;
    batch_finish = 1'b0;
    stop = 1'b0;
    batch_config = '0;
    result_bus.valid = 1'b0;
    wr_bus.req_ready = 1'b0;
    wr_bus.data_ready = 1'b0;
    wr_bus.rsp_valid = 1'b0;
    wr_bus.rsp_err = 1'b0;
    plan = null;
    $display("gna_subgraph_write_tb: start, HoldSlack %0d", hold_slack);

    test_hops("one_hop", 1);
    test_hops("two_hops", 2);
    test_hops("three_hops", 3);
    test_seed_map();
    test_empty_rows();
    test_capacity();
    test_beat_edges();
    test_cross_4k();
    test_backpressure();
    test_stop();
    test_write_error();
    test_data_error();
    test_random();

    // Check the corners that a full run must reach
    if (only_test == "") begin
      automatic string corners[$] = '{
          "hold_o raised",
          "HoldSlack results taken under hold_o",
          "burst of 1 beats",
          "burst of 4 beats",
          "array ends on a beat edge",
          "array ends mid-beat",
          "weights end on a beat edge",
          "weights end mid-beat",
          "array across a 4 KiB boundary",
          "stop in mid-batch",
          "error response",
          "write error in hop 0",
          "write error in hop 1",
          "write error in hop 2",
          "write error in hop 3",
          "result with a data error"
      };
      test = "corners";
      errors = 0;
      foreach (corners[c]) begin
        automatic int unsigned count = corner_hits.exists(corners[c]) ? corner_hits[corners[c]] : 0;
        $display("corner: %0d x %s", count, corners[c]);
        if (count == 0) fail($sformatf("never reached: %s", corners[c]));
      end
      if (errors > 0) tests_failed++;
    end

    $display("gna_subgraph_write_tb: %0d bursts, %0d bytes checked", requests_accepted, bytes_checked);
    if (tests_run == 0) begin
      $display("FAIL gna_subgraph_write_tb: no test ran");
      $fatal(1);
    end
    if (tests_failed == 0 && total_errors == 0) begin
      $display("PASS gna_subgraph_write_tb: %0d tests, %0d cycles", tests_run, cycle);
      $finish;
    end else begin
      $display("FAIL gna_subgraph_write_tb: %0d of %0d tests failed, %0d errors", tests_failed,
               tests_run, total_errors);
      $fatal(1);
    end
  end

endmodule
