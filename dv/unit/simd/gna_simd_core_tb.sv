// SIMD core unit testbench

module gna_simd_core_tb;
  import gna_pkg::*;
  import gna_simd_core_tb_pkg::*;

  localparam int unsigned LaneGroups = LanesPerCore / GroupLanes;
  localparam int unsigned LaneCountWidth = $clog2(LanesPerCore + 1);
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned IdleSettle = 8;
  localparam int unsigned ProgressCycles = 5000;

  logic clk;
  logic rst_n;
  logic flush;
  agg_op_e agg_op;
  logic [FeatureWidth-1:0] features;

  logic open;
  logic [AccSlotWidth-1:0] open_slot;
  logic [ExpBeatsWidth-1:0] open_beats;
  logic [2:0] open_blocks;
  logic [SegmentWidth-1:0] open_segment;
  logic [3:0] open_zero;
  logic [DegreeWidth-1:0] open_degree;
  logic open_split;
  logic [SplitSlotWidth-1:0] open_split_slot;
  logic open_abc_bank;
  abc_addr_t open_abc_addr;

  logic beat_valid;
  logic [AccSlotWidth-1:0] beat_slot;
  logic [1:0] beat_block;
  coef_t beat_coef;
  beat_t beat_data;

  logic drain_valid;
  logic drain_split;
  logic drain_ack;
  logic ack_enable;
  logic [AccSlotWidth-1:0] drain_slot;
  logic [1:0] drain_block;
  logic drain_last;
  lanes_t drain_data;
  logic drain_contrib;
  logic drain_zero;
  logic [LaneGroups-1:0] drain_groups;
  logic [2:0] drain_blocks;
  logic [SegmentWidth-1:0] drain_segment;
  logic [DegreeWidth-1:0] drain_degree;
  logic [SplitSlotWidth-1:0] drain_split_slot;
  logic drain_abc_bank;
  abc_addr_t drain_abc_addr;

  logic release_valid;
  logic [AccSlotWidth-1:0] release_slot;
  logic free_valid;
  logic [AccSlotWidth-1:0] free_slot;
  logic [LaneCountWidth-1:0] lanes;
  logic idle;

  gna_simd_core dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .agg_op_i          (agg_op),
      .features_i        (features),
      .open_i            (open),
      .open_slot_i       (open_slot),
      .open_beats_i      (open_beats),
      .open_blocks_i     (open_blocks),
      .open_segment_i    (open_segment),
      .open_zero_i       (open_zero),
      .open_degree_i     (open_degree),
      .open_split_i      (open_split),
      .open_split_slot_i (open_split_slot),
      .open_abc_bank_i   (open_abc_bank),
      .open_abc_addr_i   (open_abc_addr),
      .beat_valid_i      (beat_valid),
      .beat_slot_i       (beat_slot),
      .beat_block_i      (beat_block),
      .beat_coef_i       (beat_coef),
      .beat_data_i       (beat_data),
      .drain_valid_o     (drain_valid),
      .drain_split_o     (drain_split),
      .drain_ack_i       (drain_ack),
      .drain_slot_o      (drain_slot),
      .drain_block_o     (drain_block),
      .drain_last_o      (drain_last),
      .drain_data_o      (drain_data),
      .drain_contrib_o   (drain_contrib),
      .drain_zero_o      (drain_zero),
      .drain_groups_o    (drain_groups),
      .drain_blocks_o    (drain_blocks),
      .drain_segment_o   (drain_segment),
      .drain_degree_o    (drain_degree),
      .drain_split_slot_o(drain_split_slot),
      .drain_abc_bank_o  (drain_abc_bank),
      .drain_abc_addr_o  (drain_abc_addr),
      .release_i         (release_valid),
      .release_slot_i    (release_slot),
      .free_valid_o      (free_valid),
      .free_slot_o       (free_slot),
      .lanes_o           (lanes),
      .idle_o            (idle)
  );

  // Acknowledge only a valid block, as the engine does
  assign drain_ack = drain_valid && ack_enable;

  simd_model model;
  mailbox #(script_item) script;
  longint cycle;
  longint test_start;
  longint watchdog;
  int tests_run;
  int tests_failed;
  string only_test;

  // Knobs of the random traffic
  bit random_on;
  int unsigned open_pct;
  int unsigned beat_pct;
  int unsigned stick_pct;
  int unsigned ack_pct;
  int unsigned ack_stretch;
  int unsigned release_max;
  int unsigned max_beats;
  int unsigned empty_pct;
  int unsigned zero_pct;
  int unsigned split_pct;
  int unsigned extreme_pct;

  // Monitor and driver state
  bit in_reset;
  bit flush_request;
  bit lanes_on;
  bit hold_pending;
  bit idle_reported;
  logic [255:0] held_fields;
  int unsigned held_slot;
  int unsigned held_block;
  lanes_t held_data;
  int unsigned ack_wait;
  int unsigned ack_left;
  bit ack_state;
  int last_slot;
  int unsigned last_block;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Random operands, with the extreme values now and then
  function automatic coef_t random_coef();
    if (chance(extreme_pct)) return chance(50) ? coef_t'(-32768) : coef_t'(32767);
    return coef_t'($urandom());
  endfunction

  function automatic beat_t random_data();
    beat_t data;
    if (chance(extreme_pct)) begin
      for (int lane = 0; lane < LanesPerCore; lane++) begin
        data[8*lane+:8] = chance(50) ? 8'h80 : 8'h7F;
      end
      return data;
    end
    for (int word = 0; word < BeatWidth / 32; word++) data[32*word+:32] = $urandom();
    return data;
  endfunction

  function automatic simd_unit make_unit(int unsigned slot, int unsigned beats,
                                         int unsigned segment, logic [3:0] zero, bit split);
    simd_unit unit;
    unit = new(slot);
    unit.beats = beats;
    unit.segment = segment;
    unit.blocks = model.blocks_of(segment);
    unit.zero = zero;
    unit.degree = DegreeWidth'($urandom());
    unit.split = split;
    unit.split_slot = SplitSlotWidth'($urandom());
    unit.bank = 1'($urandom());
    unit.addr = abc_addr_t'($urandom());
    return unit;
  endfunction

  function automatic simd_unit random_unit(int unsigned slot);
    int unsigned segment;
    int unsigned beats;
    int unsigned targets[$];
    logic [3:0] zero;
    simd_unit unit;
    segment = $urandom_range(model.segments() - 1);
    for (int b = 0; b < 4; b++) zero[b] = chance(zero_pct);
    if (chance(empty_pct)) beats = 0;
    else if (chance(70)) beats = $urandom_range(8, 1);
    else if (chance(85)) beats = $urandom_range(40, 1);
    else beats = $urandom_range(max_beats, 1);
    unit = make_unit(slot, beats, segment, zero, chance(split_pct));
    unit.targets(targets);
    if (targets.size() == 0) unit.beats = 0;
    return unit;
  endfunction

  // Drain fields other than the data, for the hold check
  function automatic logic [255:0] drain_fields();
    return 256'({
      drain_slot,
      drain_block,
      drain_last,
      drain_contrib,
      drain_zero,
      drain_groups,
      drain_blocks,
      drain_segment,
      drain_degree,
      drain_split,
      drain_split_slot,
      drain_abc_bank,
      drain_abc_addr
    });
  endfunction

  function automatic lanes_t valid_data();
    lanes_t data;
    for (int lane = 0; lane < LanesPerCore; lane++) begin
      data[lane] = (drain_contrib && drain_groups[lane/GroupLanes]) ? drain_data[lane] : '0;
    end
    return data;
  endfunction

  function automatic drain_item capture();
    drain_item item;
    item = new();
    item.slot = 32'(drain_slot);
    item.block = 32'(drain_block);
    item.last = drain_last;
    item.data = drain_data;
    item.contrib = drain_contrib;
    item.zero = drain_zero;
    item.groups = drain_groups;
    item.blocks = 32'(drain_blocks);
    item.segment = 32'(drain_segment);
    item.degree = drain_degree;
    item.split = drain_split;
    item.split_slot = drain_split_slot;
    item.bank = drain_abc_bank;
    item.addr = drain_abc_addr;
    return item;
  endfunction

  // Check the outputs of the cycle that ends at this edge
  function automatic void monitor();
    if (in_reset) return;
    if ($isunknown({drain_valid, free_valid, idle})) begin
      model.fail($sformatf(
                 "unknown control output: drain_valid %b free_valid %b idle %b",
                 drain_valid,
                 free_valid,
                 idle
                 ));
      return;
    end

    // Drain handshake, with valid and fields held until the ack
    if (drain_valid) begin
      if ($isunknown(drain_fields())) begin
        model.fail($sformatf("unknown drain fields %h", drain_fields()));
      end
      if (hold_pending && (drain_fields() !== held_fields || valid_data() !== held_data)) begin
        model.fail($sformatf(
                   "drain changed before its ack: slot %0d block %0d became slot %0d block %0d",
                   held_slot,
                   held_block,
                   drain_slot,
                   drain_block
                   ));
      end
      hold_pending = !drain_ack;
      ack_wait = drain_ack ? 0 : ack_wait + 1;
      if (ack_wait == 16) model.hit("drain held 16 cycles without an ack");
      held_fields = drain_fields();
      held_data   = valid_data();
      held_slot   = 32'(drain_slot);
      held_block  = 32'(drain_block);
      if (drain_ack) model.drained(capture(), $urandom_range(release_max, 1));
    end else if (hold_pending) begin
      model.fail($sformatf(
                 "drain_valid dropped without an ack (slot %0d block %0d)", held_slot, held_block));
      hold_pending = 1'b0;
    end

    // Free reports
    if (free_valid) begin
      if ($isunknown(free_slot)) model.fail("unknown free slot");
      else model.freed(32'(free_slot));
    end
    model.check_timeouts();

    // Lane count
    if (lanes_on) begin
      if ($isunknown(lanes)) model.fail("unknown lanes_o");
      else if (lanes > LaneCountWidth'(LanesPerCore))
        model.fail($sformatf("lanes_o is %0d", lanes));
      else model.lanes_seen += 64'(lanes);
    end

    // Idle only without work
    if (idle && model.busy(2)) begin
      if (!idle_reported) model.fail("idle_o high while a slot is open, complete or draining");
      idle_reported = 1'b1;
    end else begin
      idle_reported = 1'b0;
    end

    // Flush drops every slot
    if (flush) begin
      if (!model.all_free()) model.hit("flush with slots in use");
      model.clear();
      hold_pending = 1'b0;
      lanes_on = 1'b0;
    end
  endfunction

  function automatic bit next_ack();
    if (ack_left == 0) begin
      ack_state = chance(ack_pct);
      ack_left  = $urandom_range(ack_stretch, 1);
    end
    ack_left--;
    return ack_state;
  endfunction

  // Drive a beat and record it in the model
  task automatic send_beat(int unsigned slot, int unsigned block, longint at);
    coef_t coef;
    beat_t data;
    coef = random_coef();
    data = random_data();
    beat_valid <= 1'b1;
    beat_slot  <= AccSlotWidth'(slot);
    beat_block <= 2'(block);
    beat_coef  <= coef;
    beat_data  <= data;
    model.beat(slot, block, coef, data, at);
    last_slot  = slot;
    last_block = block;
  endtask

  task automatic send_open(simd_unit unit, longint at);
    open <= 1'b1;
    open_slot <= AccSlotWidth'(unit.slot);
    open_beats <= ExpBeatsWidth'(unit.beats);
    open_blocks <= 3'(unit.blocks);
    open_segment <= SegmentWidth'(unit.segment);
    open_zero <= unit.zero;
    open_degree <= unit.degree;
    open_split <= unit.split;
    open_split_slot <= unit.split_slot;
    open_abc_bank <= unit.bank;
    open_abc_addr <= unit.addr;
    model.open(unit, at);
  endtask

  // Random open and beat of one cycle
  task automatic random_cycle(longint at);
    int unsigned free_slots[$];
    int unsigned ready_slots[$];
    int unsigned targets[$];
    int unsigned slot;
    int unsigned block;
    if (chance(open_pct)) begin
      for (int s = 0; s < Slots; s++) if (model.is_free(s)) free_slots.push_back(s);
      if (free_slots.size() > 0) begin
        send_open(random_unit(free_slots[$urandom_range(free_slots.size()-1)]), at);
      end
    end
    if (chance(beat_pct)) begin
      for (int s = 0; s < Slots; s++) if (model.can_beat(s, at)) ready_slots.push_back(s);
      if (ready_slots.size() == 0) return;
      slot = ready_slots[$urandom_range(ready_slots.size()-1)];
      if (last_slot >= 0 && model.can_beat(last_slot, at) && chance(stick_pct)) slot = last_slot;
      model.slot_units[slot].targets(targets);
      block = targets[$urandom_range(targets.size()-1)];
      if (int'(slot) == last_slot && !model.slot_units[slot].zero[last_block]
          && last_block < model.slot_units[slot].blocks && chance(
              stick_pct
          )) begin
        block = last_block;
      end
      send_beat(slot, block, at);
    end
  endtask

  // Inputs of the next cycle
  task automatic drive();
    longint at;
    script_item item;
    at = cycle + 1;
    flush <= 1'b0;
    open <= 1'b0;
    open_slot <= AccSlotWidth'($urandom());
    open_beats <= ExpBeatsWidth'($urandom());
    open_blocks <= 3'($urandom());
    open_segment <= SegmentWidth'($urandom());
    open_zero <= 4'($urandom());
    open_degree <= DegreeWidth'($urandom());
    open_split <= 1'($urandom());
    open_split_slot <= SplitSlotWidth'($urandom());
    open_abc_bank <= 1'($urandom());
    open_abc_addr <= abc_addr_t'($urandom());
    beat_valid <= 1'b0;
    beat_slot <= AccSlotWidth'($urandom());
    beat_block <= 2'($urandom());
    beat_coef <= coef_t'($urandom());
    beat_data <= random_data();
    release_valid <= 1'b0;
    release_slot <= AccSlotWidth'($urandom());
    ack_enable <= 1'b0;
    if (in_reset) return;
    if (flush_request) begin
      flush <= 1'b1;
      flush_request = 1'b0;
      return;
    end
    ack_enable <= next_ack();

    // Release one finished slot that is due
    for (int s = 0; s < Slots; s++) begin
      if (model.slot_units[s].state == SLOT_RELEASE && model.slot_units[s].release_at <= at) begin
        release_valid <= 1'b1;
        release_slot  <= AccSlotWidth'(s);
        model.released(s, at);
        break;
      end
    end

    // Directed items wait until they are legal
    if (script.try_peek(item) > 0) begin
      if (item.unit != null && !model.is_free(item.unit.slot)) return;
      if (item.beat_slot >= 0 && !model.can_beat(item.beat_slot, at)) return;
      void'(script.try_get(item));
      if (item.unit != null) send_open(item.unit, at);
      if (item.beat_slot >= 0) send_beat(item.beat_slot, item.beat_block, at);
    end else if (random_on) begin
      random_cycle(at);
    end
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    model.cycle = cycle;
    if (cycle - test_start > watchdog) begin
      model.fail($sformatf("watchdog: test still running after %0d cycles", watchdog));
      $display("FAIL %s", model.test);
      $display("FAIL gna_simd_core_tb: watchdog");
      $fatal(1);
    end
    if ((cycle - test_start) % longint'(ProgressCycles) == 0) begin
      $display("[%0d] %s: %s", cycle, model.test, model.summary());
    end
    monitor();
    drive();
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) step();
  endtask

  task automatic reset_core();
    in_reset = 1'b1;
    rst_n <= 1'b0;
    run_cycles(ResetCycles);
    rst_n <= 1'b1;
    in_reset = 1'b0;
    model.clear();
    hold_pending = 1'b0;
    step();
  endtask

  task automatic flush_script();
    script_item item;
    while (script.try_get(item) > 0) continue;
  endtask

  // Flush in the current traffic, then wait for idle before new traffic
  task automatic flush_core();
    bit random_saved;
    random_saved = random_on;
    random_on = 1'b0;
    flush_script();
    flush_request = 1'b1;
    $display("[%0d] %s: flush", cycle, model.test);
    run_cycles(2);
    for (int wait_cycles = 0; !idle; wait_cycles++) begin
      if (wait_cycles == IdleSettle) begin
        model.fail("idle_o not high after a flush");
        break;
      end
      step();
    end
    run_cycles(IdleSettle);
    if (model.units_opened > 0) begin
      $display("[%0d] %s: before the flush %s", cycle, model.test, model.summary());
    end
    model.clear_counts();
    lanes_on  = 1'b1;
    random_on = random_saved;
  endtask

  task automatic default_knobs();
    random_on = 1'b0;
    open_pct = 30;
    beat_pct = 80;
    stick_pct = 50;
    ack_pct = 100;
    ack_stretch = 1;
    release_max = 4;
    max_beats = 255;
    empty_pct = 5;
    zero_pct = 10;
    split_pct = 50;
    extreme_pct = 10;
  endtask

  function automatic bit selected(string name);
    return only_test == "" || only_test == name;
  endfunction

  task automatic start_test(string name, agg_op_e op, int unsigned row, longint budget);
    model.test = name;
    model.errors = 0;
    model.op = op;
    model.features = row;
    test_start = cycle;
    watchdog = budget;
    flush_script();
    default_knobs();
    agg_op   <= op;
    features <= FeatureWidth'(row);

    // Start every other test with a flush, as a new job does
    if (tests_run % 2 == 0 || tests_failed > 0) reset_core();
    else begin
      model.clear_counts();
      flush_core();
    end
    model.clear_counts();
    lanes_on  = 1'b1;
    last_slot = -1;
    $display("[%0d] %s: start, %s, D = %0d", cycle, name, op.name(), row);
  endtask

  // Drain everything, then check idle, the lane count and the totals
  task automatic finish_test();
    open_pct = 0;
    if (beat_pct < 50) beat_pct = 50;
    while (script.num() > 0 || !model.all_free()) step();
    for (int wait_cycles = 0; !idle; wait_cycles++) begin
      if (wait_cycles == IdleSettle) begin
        model.fail("idle_o not high after every slot was freed");
        break;
      end
      step();
    end
    random_on = 1'b0;
    run_cycles(IdleSettle);
    if (!idle) model.fail("idle_o fell with no traffic");
    if (model.lanes_seen != model.lanes_expected) begin
      model.fail($sformatf(
                 "lanes_o summed to %0d, expected %0d", model.lanes_seen, model.lanes_expected));
    end
    if (model.units_done != model.units_opened || model.frees != model.units_opened) begin
      model.fail($sformatf(
                 "%0d units opened, %0d drained, %0d freed",
                 model.units_opened,
                 model.units_done,
                 model.frees
                 ));
    end
    if (model.units_done == 0) model.fail("no unit completed");
    tests_run++;
    $display("[%0d] %s: %s", cycle, model.test, model.summary());
    if (model.errors == 0) begin
      $display("PASS %s: %0d cycles", model.test, cycle - test_start);
    end else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", model.test, model.errors);
    end
  endtask

  function automatic int letter(byte code);
    case (code)
      "X": return 0;
      "Y": return 1;
      "Z": return 2;
      default: return -1;
    endcase
  endfunction

  // Queue a pattern of beats over up to three targets X, Y and Z ('.' is idle)
  task automatic queue_pattern(string pattern, int unsigned slots[3], int unsigned blocks[3],
                               bit split);
    int unsigned counts[Slots];
    bit opened[Slots];
    foreach (counts[s]) counts[s] = 0;
    foreach (opened[s]) opened[s] = 1'b0;
    for (int i = 0; i < pattern.len(); i++) begin
      if (letter(pattern[i]) >= 0) counts[slots[letter(pattern[i])]]++;
    end
    for (int i = 0; i < pattern.len(); i++) begin
      int unsigned slot;
      script_item  item;
      if (letter(pattern[i]) < 0) continue;
      slot = slots[letter(pattern[i])];
      if (opened[slot]) continue;
      opened[slot] = 1'b1;
      item = new(make_unit(slot, counts[slot], 0, 4'b0000, split));
      script.put(item);
    end
    for (int i = 0; i < pattern.len(); i++) begin
      script_item item;
      if (letter(pattern[i]) >= 0) begin
        item = new(null, slots[letter(pattern[i])], blocks[letter(pattern[i])]);
      end else begin
        item = new();
      end
      script.put(item);
    end
  endtask

  // Run patterns on blocks of one slot, on separate slots and on a mix
  task automatic pattern_test(string name, agg_op_e op, string patterns[$]);
    int unsigned rotate;
    if (!selected(name)) return;
    start_test(name, op, 256, 40000);
    rotate = 0;
    foreach (patterns[p]) begin
      for (int mapping = 0; mapping < 3; mapping++) begin
        int unsigned slots [3];
        int unsigned blocks[3];
        case (mapping)
          0: begin
            slots  = '{rotate % Slots, rotate % Slots, rotate % Slots};
            blocks = '{0, 1, 3};
          end
          1: begin
            slots  = '{rotate % Slots, (rotate + 1) % Slots, (rotate + 2) % Slots};
            blocks = '{2, 2, 2};
          end
          default: begin
            slots  = '{rotate % Slots, (rotate + 3) % Slots, rotate % Slots};
            blocks = '{1, 1, 2};
          end
        endcase
        queue_pattern(patterns[p], slots, blocks, (rotate % 2) == 0);
        rotate++;
        while (script.num() > 0) step();
      end
      $display("[%0d] %s: pattern %s done", cycle, name, patterns[p]);
    end
    finish_test();
  endtask

  // One-beat slots drained right after their beat, and reopened at once
  task automatic one_beat_test(agg_op_e op);
    script_item item;
    if (!selected("one_beat_drain")) return;
    start_test("one_beat_drain", op, 16, 20000);
    for (int round = 0; round < 24; round++) begin
      int unsigned slot;
      slot = (round < 16) ? round % Slots : 5;
      item = new(make_unit(slot, 1, 0, 4'b0000, round % 3 != 0));
      script.put(item);
      item = new(null, slot, 0);
      script.put(item);
      release_max = 1 + round % 2;
      while (script.num() > 0) step();
    end
    finish_test();
  endtask

  // Reopen a slot in the cycle after its free report
  task automatic reopen_test(agg_op_e op);
    script_item item;
    if (!selected("reopen")) return;
    start_test("reopen", op, 512, 40000);
    release_max = 1;
    for (int round = 0; round < 30; round++) begin
      int unsigned slot;
      int unsigned beats;
      slot  = (round / 10) * 3;
      beats = 1 + round % 5;
      item  = new(make_unit(slot, beats, round % 2, 4'b0000, round % 2 == 0));
      script.put(item);
      for (int i = 0; i < beats; i++) begin
        item = new(null, slot, (round + i) % 4);
        script.put(item);
      end
      while (script.num() > 0) step();
    end
    finish_test();
  endtask

  // Short slots complete and drain while one long slot takes a beat most cycles
  task automatic drain_overlap_test(agg_op_e op);
    script_item  item;
    int unsigned next_short;
    int unsigned long_beats;
    if (!selected("drain_while_accumulate")) return;
    start_test("drain_while_accumulate", op, 1024, 40000);
    ack_pct = 60;
    ack_stretch = 3;
    for (int round = 0; round < 3; round++) begin
      item = new(make_unit(0, 240, round, 4'b0000, round != 1));
      script.put(item);
      next_short = 1;
      long_beats = 0;
      for (int i = 0; long_beats < 240; i++) begin
        if (i % 8 == 0 && i < 200) begin
          item = new(make_unit(next_short, 2, 3 - round, 4'b0000, i % 16 == 0), 0, i % 4);
          script.put(item);
          long_beats++;
        end else if (i % 8 == 4 && i < 200) begin
          item = new(null, next_short, 1);
          script.put(item);
          item = new(null, next_short, 3);
          script.put(item);
          next_short = next_short % (Slots - 1) + 1;
        end else begin
          item = new(null, 0, (i / 3) % 4);
          script.put(item);
          long_beats++;
        end
      end
      while (script.num() > 0) step();
      $display("[%0d] drain_while_accumulate: round %0d queued", cycle, round);
    end
    finish_test();
  endtask

  // Units that expect no beats, and blocks left without beats
  task automatic empty_test(agg_op_e op);
    script_item item;
    if (!selected("empty_blocks")) return;
    start_test("empty_blocks", op, 768, 40000);
    ack_pct = 70;
    for (int round = 0; round < 16; round++) begin
      int unsigned slot;
      slot = round % Slots;
      item = new(make_unit(slot, 0, round % 3, 4'(round), round % 2 == 0));
      script.put(item);
    end
    for (int round = 0; round < 16; round++) begin
      int unsigned slot;
      simd_unit unit;
      slot = (round * 3) % Slots;
      unit = make_unit(slot, 3, round % 3, 4'b0000, round % 2 == 1);
      item = new(unit);
      script.put(item);
      for (int i = 0; i < 3; i++) begin
        item = new(null, slot, (round % unit.blocks + i * (round / 8)) % unit.blocks);
        script.put(item);
      end
    end
    while (script.num() > 0) step();
    $display("[%0d] empty_blocks: directed units done, random units follow", cycle);
    random_on = 1'b1;
    empty_pct = 30;
    zero_pct  = 30;
    run_cycles(3000);
    finish_test();
  endtask

  // Full beat counts of extreme operands, the largest sums in use
  task automatic extremes_test(agg_op_e op);
    script_item item;
    if (!selected("extremes")) return;
    start_test($sformatf("extremes_%s", op == AGG_MAX ? "max" : "sum"), op, 1024, 20000);
    extreme_pct = 100;
    for (int round = 0; round < 4; round++) begin
      item = new(make_unit(round, 255, round, 4'b0000, round % 2 == 0));
      script.put(item);
      for (int i = 0; i < 255; i++) begin
        item = new(null, round, (round == 3) ? i % 4 : round);
        script.put(item);
      end
    end
    finish_test();
  endtask

  // Random traffic with a given setting
  task automatic random_test(string name, agg_op_e op, int unsigned row, int unsigned cycles);
    if (!selected(name)) return;
    start_test(name, op, row, longint'(cycles) + 20000);
    random_on = 1'b1;
    run_cycles(cycles);
    finish_test();
  endtask

  task automatic row_test();
    int unsigned rows[5] = '{16, 48, 80, 144, 4000};
    if (!selected("row_lengths")) return;
    foreach (rows[r]) begin
      start_test($sformatf("row_lengths_%0d", rows[r]), (r % 2 == 0) ? AGG_SUM : AGG_MAX, rows[r],
                 30000);
      random_on = 1'b1;
      open_pct  = 40;
      run_cycles(2500);
      finish_test();
    end
  endtask

  task automatic backpressure_test(agg_op_e op);
    if (!selected("backpressure")) return;
    start_test("backpressure", op, 2048, 60000);
    random_on = 1'b1;
    ack_pct = 35;
    ack_stretch = 40;
    release_max = 20;
    run_cycles(6000);
    finish_test();
  endtask

  task automatic flush_test(agg_op_e op);
    if (!selected("flush")) return;
    start_test("flush", op, 1536, 60000);
    random_on = 1'b1;
    ack_pct   = 60;
    for (int round = 0; round < 5; round++) begin
      run_cycles($urandom_range(1500, 50));
      flush_core();
    end
    run_cycles(1500);
    finish_test();
  endtask

  task automatic long_test(int unsigned round);
    agg_op_e ops[3] = '{AGG_SUM, AGG_MEAN, AGG_MAX};
    if (!selected("random_long")) return;
    start_test($sformatf("random_long_%0d", round), ops[round], 16 * $urandom_range(256, 1), 60000);
    random_on = 1'b1;
    open_pct = $urandom_range(60, 5);
    beat_pct = $urandom_range(100, 30);
    stick_pct = $urandom_range(90, 0);
    ack_pct = $urandom_range(100, 30);
    ack_stretch = $urandom_range(10, 1);
    release_max = $urandom_range(12, 1);
    empty_pct = $urandom_range(20);
    zero_pct = $urandom_range(30);
    split_pct = $urandom_range(100);
    $display("random_long: open %0d%% beat %0d%% stick %0d%% ack %0d%%/%0d release %0d", open_pct,
             beat_pct, stick_pct, ack_pct, ack_stretch, release_max);
    run_cycles(20000);
    finish_test();
  endtask

  initial begin
    int unsigned seed;
    automatic string back_to_back[$] = '{"XXXXXXXXXXXXXXXX", "XXXXYYYYXXXXZZZZXXXX"};
    automatic string xyx[$] = '{"XYX", "XYXYXYXYXYXY", "XYZXYZXYZXYZ", "XYYXXY", "XZYZXZYX"};
    automatic string xx[$] = '{"XX", "XX.XX..XX...XX", "XXYYXXZZXX", "X.XX.XXX"};
    automatic
    string
    gaps[$] = '{"X.X.X.X.X", "X..X..X..X", "X...X...X", "XY.X.YX", "X.YX..X", "XYZ.X.YZX"};
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", only_test)) only_test = "";
    model = new();
    script = new();
    cycle = 0;
    test_start = 0;
    watchdog = 1000;
    tests_run = 0;
    tests_failed = 0;
    in_reset = 1'b1;
    flush_request = 1'b0;
    lanes_on = 1'b0;
    hold_pending = 1'b0;
    idle_reported = 1'b0;
    ack_left = 0;
    ack_state = 1'b0;
    last_slot = -1;
    last_block = 0;
    default_knobs();
    rst_n = 1'b0;
    agg_op = AGG_SUM;
    features = FeatureWidth'(256);
    drive();
    $display("gna_simd_core_tb: start");

    pattern_test("back_to_back", AGG_SUM, back_to_back);
    pattern_test("xyx", AGG_SUM, xyx);
    pattern_test("xx", AGG_MAX, xx);
    pattern_test("gaps", AGG_SUM, gaps);
    pattern_test("xyx_max", AGG_MAX, xyx);
    pattern_test("gaps_max", AGG_MAX, gaps);
    extremes_test(AGG_SUM);
    extremes_test(AGG_MAX);
    one_beat_test(AGG_SUM);
    reopen_test(AGG_MAX);
    drain_overlap_test(AGG_SUM);
    empty_test(AGG_MAX);
    random_test("sum", AGG_SUM, 16 * $urandom_range(256, 1), 4000);
    random_test("mean", AGG_MEAN, 16 * $urandom_range(256, 1), 4000);
    random_test("max", AGG_MAX, 16 * $urandom_range(256, 1), 4000);
    row_test();
    backpressure_test(AGG_MEAN);
    flush_test(AGG_SUM);
    flush_test(AGG_MAX);
    for (int round = 0; round < 3; round++) long_test(round);

    // Corner cases that a full run must reach
    model.test = "corners";
    if (only_test == "") begin
      automatic
      string
      corners[$] = '{
          "same block 1 cycles apart",
          "same block 2 cycles apart",
          "same block 3 cycles apart",
          "same block 4 cycles apart",
          "other slot in the cycle before",
          "other block of the slot in the cycle before",
          "first beat 3 cycles after the open",
          "slot opened right after its free report",
          "unit opened without beats",
          "beat in the cycle of a drain handshake",
          "block without beats drained",
          "zero block drained",
          "split slot done in the cycle of a release",
          "drain held 16 cycles without an ack",
          "flush with slots in use"
      };
      foreach (corners[c]) begin
        $display("corner: %0d x %s", model.hit_count(corners[c]), corners[c]);
        if (model.hit_count(corners[c]) == 0)
          model.fail($sformatf("never reached: %s", corners[c]));
      end
    end

    if (tests_run == 0) begin
      $display("FAIL gna_simd_core_tb: no test ran");
      $fatal(1);
    end
    if (tests_failed == 0 && model.total_errors == 0) begin
      $display("PASS gna_simd_core_tb: %0d tests, %0d cycles", tests_run, cycle);
      $finish;
    end else begin
      $display("FAIL gna_simd_core_tb: %0d of %0d tests failed, %0d errors", tests_failed,
               tests_run, model.total_errors);
      $fatal(1);
    end
  end

endmodule
