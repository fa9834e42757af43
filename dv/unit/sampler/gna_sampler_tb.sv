// Sampler unit test

module gna_sampler_tb;
  import gna_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned ProgressCycles = 20000;
  localparam int unsigned RandomVertices = 3000;
  localparam int unsigned ClearVertices = 1500;
  localparam int unsigned PipelineCycles = 24;
  localparam logic [3:0][31:0] RoundConstant = {
    32'h5CEDC834, 32'hF39CC060, 32'h7F4A7C15, 32'h9E3779B9
  };

  typedef struct {
    vertex_t                vertex;
    logic [31:0]            base;
    logic [31:0]            degree;
    logic [DegreeWidth-1:0] limit;
    logic [31:0]            seed;
  } job_t;

  typedef struct packed {
    logic                   head;
    logic                   strided;
    logic                   last;
    vertex_t                vertex;
    logic [DegreeWidth-1:0] count;
    logic [31:0]            position;
  } item_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic [DegreeWidth-1:0] sample_limit;
  logic [31:0] seed;
  logic vertex_valid;
  logic vertex_ready;
  vertex_t vertex;
  logic [31:0] vertex_base;
  logic [31:0] vertex_degree;
  logic item_valid;
  logic item_ready;
  logic item_head;
  logic item_last;
  vertex_t item_vertex;
  logic [DegreeWidth-1:0] item_count;
  logic [31:0] item_position;
  logic busy;

  job_t jobs[$];
  item_t expected[$];
  string test;
  longint cycle;
  longint test_start;
  longint watchdog;
  int unsigned errors;
  int unsigned tests_run;
  int unsigned tests_failed;
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned clear_pct;
  bit vary_ready;
  bit offered;
  longint unsigned vertices_taken;
  longint unsigned items_checked;
  longint unsigned items_total;
  longint unsigned positions_strided;
  longint unsigned clears;

  initial clk = 1'b0;
  always #1 clk = !clk;

  gna_sampler u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .sample_limit_i (sample_limit),
      .seed_i         (seed),
      .vertex_valid_i (vertex_valid),
      .vertex_ready_o (vertex_ready),
      .vertex_i       (vertex),
      .vertex_base_i  (vertex_base),
      .vertex_degree_i(vertex_degree),
      .item_valid_o   (item_valid),
      .item_ready_i   (item_ready),
      .item_head_o    (item_head),
      .item_last_o    (item_last),
      .item_vertex_o  (item_vertex),
      .item_count_o   (item_count),
      .item_position_o(item_position),
      .busy_o         (busy)
  );

  // Reference rule, with the stratum bounds as plain quotients
  function automatic logic [31:0] reference_hash(vertex_t v, int unsigned stratum,
                                                 logic [31:0] hash_seed);
    logic [31:0] x;
    logic [31:0] y;
    x = v;
    y = hash_seed ^ (32'(stratum) << 27);
    for (int r = 0; r < 4; r++) begin
      x = {x[7:0], x[31:8]} + y;
      x = x ^ RoundConstant[r];
      y = {y[28:0], y[31:29]} ^ x;
    end
    return y;
  endfunction

  function automatic void expect_vertex(job_t job);
    longint unsigned degree;
    longint unsigned limit;
    longint unsigned count;
    longint unsigned low;
    longint unsigned high;
    longint unsigned offset;
    longint unsigned position;
    degree = job.degree;
    limit  = job.limit;
    count  = (degree <= limit) ? degree : limit;
    expected.push_back('{head: 1'b1, strided: 1'b0, last: count == 0, vertex: job.vertex,
                       count: DegreeWidth'(count), position: '0});
    for (longint unsigned s = 0; s < count; s++) begin
      if (degree <= limit) begin
        position = longint'(job.base) + s;
      end else begin
        low = s * degree / limit;
        high = (s + 1) * degree / limit;
        offset = (longint'(reference_hash(job.vertex, int'(s), job.seed)) * (high - low)) >> 32;
        position = longint'(job.base) + low + offset;
      end
      expected.push_back('{head: 1'b0, strided: degree > limit, last: s == count - 1,
                         vertex: job.vertex, count: DegreeWidth'(count), position: position[31:0]
                         });
    end
    items_total += count + 1;
  endfunction

  function automatic job_t make_job(logic [DegreeWidth-1:0] limit, logic [31:0] degree);
    job_t job;
    job.vertex = $urandom();
    job.degree = degree;
    job.limit  = limit;
    job.seed   = $urandom();
    job.base   = 32'(({$urandom(), $urandom()}) % (64'h1_0000_0000 - 64'(degree)));
    return job;
  endfunction

  function automatic logic [31:0] random_degree(logic [DegreeWidth-1:0] limit);
    int unsigned shape;
    shape = $urandom_range(5);
    unique case (shape)
      0: return $urandom_range(int'(limit) + 1);
      1: return $urandom_range(3 * int'(limit));
      2: return $urandom_range(300);
      3: return $urandom_range(65536);
      4: return $urandom() >> $urandom_range(31);
      default: return 32'hFFFF_FFFF - $urandom_range(64);
    endcase
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR [%0d] %s: %s", cycle, test, message);
  endtask

  // Check every accepted item and record every accepted vertex
  task automatic monitor();
    item_t want;
    if (clear) begin
      expected.delete();
      if (vertex_valid && vertex_ready) offered = 0;
      return;
    end
    if (vertex_valid && vertex_ready) begin
      expect_vertex('{vertex: vertex, base: vertex_base, degree: vertex_degree,
                    limit: sample_limit, seed: seed});
      vertices_taken++;
      offered = 0;
    end
    if (item_valid && item_ready) begin
      if (expected.size() == 0) begin
        fail($sformatf("item for vertex %0d with no vertex left", item_vertex));
      end else begin
        want = expected.pop_front();
        if (item_head !== want.head || item_last !== want.last || item_vertex !== want.vertex
            || item_count !== want.count || (!want.head && item_position !== want.position))
          fail($sformatf(
               "vertex %0d: got head %0b last %0b vertex %0d count %0d position %0d, want head %0b last %0b vertex %0d count %0d position %0d",
               want.vertex,
               item_head,
               item_last,
               item_vertex,
               item_count,
               item_position,
               want.head,
               want.last,
               want.vertex,
               want.count,
               want.position
               ));
        items_checked++;
        if (want.strided) positions_strided++;
      end
    end
  endtask

  // Offer the next vertex and set the item ready. Fields are random while no
  // vertex is offered.
  task automatic drive();
    job_t job;
    if (!offered && jobs.size() != 0 && $urandom_range(99) < valid_pct) begin
      job = jobs.pop_front();
      vertex_valid <= 1'b1;
      vertex <= job.vertex;
      vertex_base <= job.base;
      vertex_degree <= job.degree;
      sample_limit <= job.limit;
      seed <= job.seed;
      offered = 1;
    end else if (!offered) begin
      vertex_valid <= 1'b0;
      vertex <= $urandom();
      vertex_base <= $urandom();
      vertex_degree <= $urandom();
      sample_limit <= DegreeWidth'($urandom());
      seed <= $urandom();
    end
    if (vary_ready && (cycle % 64) == 0) ready_pct = $urandom_range(100);
    item_ready <= $urandom_range(99) < ready_pct;
    clear <= offered && $urandom_range(999) < clear_pct;
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle - test_start > watchdog) begin
      $display("FAIL %s: watchdog, still running after %0d cycles", test, cycle - test_start);
      $display("FAIL gna_sampler_tb: watchdog");
      $fatal(1);
    end
    if ((cycle - test_start) % longint'(ProgressCycles) == 0)
      $display(
          "[%0d] %s: %0d vertices taken, %0d items checked",
          cycle,
          test,
          vertices_taken,
          items_checked
      );
    if (clear) clears++;
    monitor();
    drive();
  endtask

  task automatic start_test(string name, int unsigned valid, int unsigned ready);
    test = name;
    errors = 0;
    test_start = cycle;
    valid_pct = valid;
    ready_pct = ready;
    vary_ready = 0;
    clear_pct = 0;
    vertices_taken = 0;
    items_checked = 0;
    items_total = 0;
    positions_strided = 0;
    clears = 0;
    offered = 0;
    expected.delete();
    $display("[%0d] %s: start, %0d vertices", cycle, name, jobs.size());
    rst_n <= 1'b0;
    clear <= 1'b0;
    vertex_valid <= 1'b0;
    item_ready <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    watchdog = 200 + 40 * longint'(jobs.size()) * 100 / longint'(valid < ready ? valid : ready);
  endtask

  // Run until every vertex is taken and every item checked, then let the unit go idle
  task automatic run_test();
    while (jobs.size() != 0 || offered || expected.size() != 0) step();
    clear <= 1'b0;
    vertex_valid <= 1'b0;
    repeat (PipelineCycles) step();
    if (busy) fail("busy after the last item");
    if (expected.size() != 0) fail($sformatf("%0d items never came", expected.size()));
  endtask

  task automatic finish_test();
    tests_run++;
    if (errors == 0)
      $display(
          "PASS %s: %0d vertices, %0d items (%0d strided positions), %0d clears, %0d cycles",
          test,
          vertices_taken,
          items_checked,
          positions_strided,
          clears,
          cycle - test_start
      );
    else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", test, errors);
    end
  endtask

  // Every limit with degrees around it and far above it
  task automatic queue_edges();
    logic [31:0] degrees[$];
    for (int unsigned limit = 1; limit <= MaxSample; limit++) begin
      degrees = '{
          0,
          1,
          limit - 1,
          limit,
          limit + 1,
          2 * limit - 1,
          2 * limit,
          2 * limit + 1,
          3 * limit + 1,
          1000,
          65535,
          65536,
          32'h8000_0000,
          32'hFFFF_FFFE,
          32'hFFFF_FFFF,
          $urandom(),
          $urandom_range(100)
      };
      foreach (degrees[i]) jobs.push_back(make_job(DegreeWidth'(limit), degrees[i]));
    end
  endtask

  task automatic queue_random(int unsigned count);
    logic [DegreeWidth-1:0] limit;
    repeat (count) begin
      limit = DegreeWidth'($urandom_range(MaxSample, 1));
      jobs.push_back(make_job(limit, random_degree(limit)));
    end
  endtask

  initial begin
    longint start;
    longint unsigned items;
    rst_n = 1'b0;
    clear = 1'b0;
    vertex_valid = 1'b0;
    item_ready = 1'b0;
    cycle = 0;
    tests_run = 0;
    tests_failed = 0;

    // Run the limit edges at full rate and check that one item leaves every cycle
    queue_edges();
    start_test("edges_full_rate", 100, 100);
    start = cycle;
    run_test();
    items = items_total;
    if (cycle - start > longint'(items) + 2 * PipelineCycles)
      fail($sformatf("%0d items took %0d cycles", items, cycle - start));
    finish_test();

    // Run them again under back-pressure and gaps
    queue_edges();
    start_test("edges_backpressure", 60, 45);
    run_test();
    finish_test();

    // Run random limits and degrees with the ready rate changing
    queue_random(RandomVertices);
    start_test("random", 85, 70);
    vary_ready = 1;
    run_test();
    finish_test();

    // Clear the unit at random while vertices are in flight
    queue_random(ClearVertices);
    start_test("clear", 80, 60);
    clear_pct = 4;
    run_test();
    if (clears == 0) fail("no clear was given");
    finish_test();

    if (tests_run == 0) begin
      $display("FAIL gna_sampler_tb: no test ran");
      $fatal(1);
    end else if (tests_failed == 0) begin
      $display("PASS gna_sampler_tb: %0d tests, %0d cycles", tests_run, cycle);
      $finish;
    end else begin
      $display("FAIL gna_sampler_tb: %0d of %0d tests failed", tests_failed, tests_run);
      $fatal(1);
    end
  end

endmodule
