// SIMD core testbench model

package gna_simd_core_tb_pkg;
  import gna_pkg::*;

  localparam int unsigned Lanes = LanesPerCore;
  localparam int unsigned GroupLanes = 16;
  localparam int unsigned Groups = LanesPerCore / GroupLanes;
  localparam int unsigned Blocks = BlocksPerSegment;
  localparam int unsigned Slots = AccSlots;
  localparam int unsigned MaxErrors = 20;

  // Cycles a slot may wait for its free report or for its drain to start
  localparam int unsigned FreeTimeout = 64;
  localparam int unsigned DrainTimeout = 5000;
  localparam int unsigned DrainStarts = 2 * AccSlots;

  typedef enum int {
    SLOT_FREE,
    SLOT_OPEN,
    SLOT_DONE,
    SLOT_DRAINING,
    SLOT_RELEASE,
    SLOT_FREEING
  } slot_state_e;

  typedef logic [LanesPerCore-1:0][AccWidth-1:0] lanes_t;

  // One work unit and its expected results
  class simd_unit;
    int unsigned slot;
    int unsigned beats;
    int unsigned blocks;
    int unsigned segment;
    logic [3:0] zero;
    logic [DegreeWidth-1:0] degree;
    bit split;
    logic [SplitSlotWidth-1:0] split_slot;
    bit bank;
    abc_addr_t addr;

    slot_state_e state;
    int unsigned sent;
    int unsigned block_beats[Blocks];
    longint acc[Blocks][Lanes];
    int unsigned next_block;
    int unsigned drains_seen;
    longint opened_at;
    longint done_at;
    longint release_at;
    longint freed_from;

    function new(int unsigned slot);
      this.slot = slot;
      state = SLOT_FREE;
      sent = 0;
      next_block = 0;
      drains_seen = 0;
      foreach (block_beats[b]) block_beats[b] = 0;
    endfunction

    // Blocks that may take beats
    function automatic void targets(ref int unsigned list[$]);
      list.delete();
      for (int unsigned b = 0; b < blocks; b++) begin
        if (!zero[b]) list.push_back(b);
      end
    endfunction

    function automatic string describe();
      return $sformatf(
          "slot %0d (beats %0d, blocks %0d, segment %0d, zero %b, split %0b)",
          slot,
          beats,
          blocks,
          segment,
          zero,
          split
      );
    endfunction
  endclass

  // One block seen on the drain port
  class drain_item;
    int unsigned slot;
    int unsigned block;
    bit last;
    lanes_t data;
    bit contrib;
    bit zero;
    logic [Groups-1:0] groups;
    int unsigned blocks;
    int unsigned segment;
    logic [DegreeWidth-1:0] degree;
    bit split;
    logic [SplitSlotWidth-1:0] split_slot;
    bit bank;
    abc_addr_t addr;
  endclass

  // Inputs of one cycle of a directed sequence; slot -1 means none
  class script_item;
    simd_unit unit;
    int beat_slot;
    int beat_block;

    function new(simd_unit unit = null, int beat_slot = -1, int beat_block = 0);
      this.unit = unit;
      this.beat_slot = beat_slot;
      this.beat_block = beat_block;
    endfunction
  endclass

  // Reference model and scoreboard of the slots
  class simd_model;
    agg_op_e op;
    int unsigned features;
    simd_unit slot_units[Slots];
    int draining;
    longint cycle;
    string test;
    int errors;
    int total_errors;

    longint unsigned beats;
    longint unsigned lanes_expected;
    longint unsigned lanes_seen;
    longint unsigned blocks_drained;
    longint unsigned units_opened;
    longint unsigned units_done;
    longint unsigned frees;
    int unsigned max_terms;
    longint unsigned contrib_blocks;

    // Corner cases reached, over the whole run
    longint unsigned hits[string];
    longint last_beat[Slots][Blocks];
    longint freed_at[Slots];
    longint last_beat_at;
    int last_beat_slot;
    int unsigned last_beat_block;
    longint last_release_at;

    function new();
      op = AGG_SUM;
      features = 256;
      cycle = 0;
      test = "start";
      errors = 0;
      total_errors = 0;
      foreach (freed_at[s]) freed_at[s] = -100;
      last_beat_at = -100;
      last_beat_slot = -1;
      last_beat_block = 0;
      last_release_at = -100;
      clear();
    endfunction

    function automatic void hit(string name);
      if (hits.exists(name)) hits[name]++;
      else hits[name] = 1;
    endfunction

    function automatic longint unsigned hit_count(string name);
      return hits.exists(name) ? hits[name] : 0;
    endfunction

    function automatic void fail(string message);
      errors++;
      total_errors++;
      $display("ERROR [%0d] %s: %s", cycle, test, message);
      if (total_errors > MaxErrors) begin
        $display("FAIL gna_simd_core_tb: too many errors");
        $fatal(1);
      end
    endfunction

    // Drop every unit, as a reset or flush does
    function automatic void clear();
      foreach (slot_units[s]) slot_units[s] = new(s);
      draining = -1;
    endfunction

    function automatic void clear_counts();
      beats = 0;
      lanes_expected = 0;
      lanes_seen = 0;
      blocks_drained = 0;
      units_opened = 0;
      units_done = 0;
      frees = 0;
      max_terms = 0;
      contrib_blocks = 0;
    endfunction

    // Row shape
    function automatic int unsigned segments();
      return (features / 16 + 15) / 16;
    endfunction

    function automatic int unsigned blocks_of(int unsigned segment);
      int unsigned groups_left;
      groups_left = features / 16 - 16 * segment;
      return (groups_left >= 16) ? 4 : (groups_left + 3) / 4;
    endfunction

    function automatic logic [Groups-1:0] groups_of(int unsigned segment, int unsigned block);
      logic [Groups-1:0] groups;
      for (int unsigned g = 0; g < Groups; g++) begin
        groups[g] = (features / 16 > 16 * segment + 4 * block + g);
      end
      return groups;
    endfunction

    function automatic bit is_free(int unsigned slot);
      return slot_units[slot].state == SLOT_FREE;
    endfunction

    function automatic bit all_free();
      foreach (slot_units[s]) if (slot_units[s].state != SLOT_FREE) return 1'b0;
      return 1'b1;
    endfunction

    // Slot holds work that must keep idle_o low
    function automatic bit busy(longint settle);
      foreach (slot_units[s]) begin
        if (slot_units[s].state inside {SLOT_OPEN, SLOT_DONE, SLOT_DRAINING}
            && slot_units[s].opened_at + settle <= cycle) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function automatic bit can_beat(int unsigned slot, longint at);
      simd_unit unit;
      unit = slot_units[slot];
      return unit.state == SLOT_OPEN && unit.sent < unit.beats && at >= unit.opened_at + 3;
    endfunction

    // Record an open driven for cycle at
    function automatic void open(simd_unit unit, longint at);
      if (slot_units[unit.slot].state != SLOT_FREE) begin
        $fatal(1, "bench opened busy slot %0d", unit.slot);
      end
      unit.opened_at = at;
      if (at == freed_at[unit.slot] + 1) hit("slot opened right after its free report");
      if (unit.beats == 0) hit("unit opened without beats");
      for (int b = 0; b < Blocks; b++) last_beat[unit.slot][b] = -100;
      unit.state = (unit.beats == 0) ? SLOT_DONE : SLOT_OPEN;
      unit.done_at = at;
      slot_units[unit.slot] = unit;
      units_opened++;
    endfunction

    // Record a beat driven for cycle at
    function automatic void beat(int unsigned slot, int unsigned block, coef_t coef, beat_t data,
                                 longint at);
      simd_unit unit;
      logic [Groups-1:0] groups;
      unit = slot_units[slot];
      if (!can_beat(slot, at) || block >= unit.blocks) begin
        $fatal(1, "bench sent an illegal beat to slot %0d block %0d", slot, block);
      end
      if (unit.sent == 0 && at == unit.opened_at + 3) hit("first beat 3 cycles after the open");
      if (at - last_beat[slot][block] <= 4) begin
        hit($sformatf("same block %0d cycles apart", at - last_beat[slot][block]));
      end
      if (last_beat_at == at - 1 && last_beat_slot != int'(slot))
        hit("other slot in the cycle before");
      if (last_beat_at == at - 1 && last_beat_slot == int'(slot) && last_beat_block != block) begin
        hit("other block of the slot in the cycle before");
      end
      last_beat[slot][block] = at;
      last_beat_at = at;
      last_beat_slot = slot;
      last_beat_block = block;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        longint term;
        term = longint'($signed(data[8*lane+:8])) * longint'(coef);
        if (unit.block_beats[block] == 0) begin
          unit.acc[block][lane] = term;
        end else if (op == AGG_MAX) begin
          if (term > unit.acc[block][lane]) unit.acc[block][lane] = term;
        end else begin
          unit.acc[block][lane] += term;
        end
      end
      unit.block_beats[block]++;
      if (unit.block_beats[block] > max_terms) max_terms = unit.block_beats[block];
      unit.sent++;
      if (unit.sent == unit.beats) begin
        unit.state   = SLOT_DONE;
        unit.done_at = at;
      end
      groups = groups_of(unit.segment, block);
      lanes_expected += GroupLanes * $countones(groups);
      beats++;
    endfunction

    // Check a block at its handshake in cycle now
    function automatic void drained(drain_item item, int unsigned release_delay);
      simd_unit unit;
      logic [Groups-1:0] groups;
      int mismatches;
      unit = slot_units[item.slot];
      if (!(unit.state inside {SLOT_DONE, SLOT_DRAINING})) begin
        fail($sformatf(
             "drain of slot %0d block %0d, which is %s with %0d of %0d beats sent",
             item.slot,
             item.block,
             unit.state.name(),
             unit.sent,
             unit.beats
             ));
        return;
      end
      if (draining >= 0 && int'(item.slot) != draining) begin
        fail($sformatf("slot %0d drains while slot %0d is part drained", item.slot, draining));
      end
      if (unit.state == SLOT_DONE) begin
        foreach (slot_units[s]) begin
          if (s != item.slot && slot_units[s].state == SLOT_DONE
              && slot_units[s].done_at < cycle) begin
            slot_units[s].drains_seen++;
            if (slot_units[s].drains_seen == DrainStarts) begin
              fail($sformatf(
                   "slot %0d completed at cycle %0d and is still not drained after %0d other slots",
                   s,
                   slot_units[s].done_at,
                   DrainStarts
                   ));
            end
          end
        end
        unit.state = SLOT_DRAINING;
        draining   = item.slot;
      end
      if (item.block != unit.next_block) begin
        fail(
            $sformatf(
            "%s drained block %0d, expected block %0d", unit.describe(), item.block, unit.next_block
            ));
      end
      groups = groups_of(unit.segment, item.block);
      if (item.last != (item.block == unit.blocks - 1)) begin
        fail($sformatf("%s block %0d has last %0b", unit.describe(), item.block, item.last));
      end
      if (item.blocks != unit.blocks || item.segment != unit.segment || item.degree !== unit.degree
          || item.split != unit.split || item.split_slot !== unit.split_slot
          || item.bank != unit.bank || item.addr !== unit.addr) begin
        fail($sformatf(
             {
               "%s block %0d fields: blocks %0d segment %0d degree %0d split %0b split slot %0d",
               " bank %0b addr %0h, expected %0d %0d %0d %0b %0d %0b %0h"
             },
             unit.describe(),
             item.block,
             item.blocks,
             item.segment,
             item.degree,
             item.split,
             item.split_slot,
             item.bank,
             item.addr,
             unit.blocks,
             unit.segment,
             unit.degree,
             unit.split,
             unit.split_slot,
             unit.bank,
             unit.addr
             ));
      end
      if (item.zero !== unit.zero[item.block%Blocks]) begin
        fail($sformatf("%s block %0d zero %0b", unit.describe(), item.block, item.zero));
      end
      if (item.groups !== groups) begin
        fail($sformatf(
             "%s block %0d groups %b, expected %b", unit.describe(), item.block, item.groups, groups
             ));
      end
      if (item.contrib != (unit.block_beats[item.block%Blocks] > 0)) begin
        fail($sformatf(
             "%s block %0d contrib %0b after %0d beats",
             unit.describe(),
             item.block,
             item.contrib,
             unit.block_beats[item.block%Blocks]
             ));
      end else if (item.contrib) begin
        contrib_blocks++;
        mismatches = 0;
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (groups[lane/GroupLanes]
              && item.data[lane] !== AccWidth'(unit.acc[item.block%Blocks][lane])) begin
            mismatches++;
            if (mismatches <= 4) begin
              fail($sformatf(
                   "%s block %0d lane %0d: %0d, expected %0d (%s of %0d beats)",
                   unit.describe(),
                   item.block,
                   lane,
                   $signed(
                       item.data[lane]
                   ),
                   unit.acc[item.block%Blocks][lane],
                   op.name(),
                   unit.block_beats[item.block%Blocks]
                   ));
            end
          end
        end
        if (mismatches > 4) begin
          fail($sformatf("%s block %0d: %0d lanes wrong", unit.describe(), item.block, mismatches));
        end
      end
      blocks_drained++;
      if (last_beat_at == cycle) hit("beat in the cycle of a drain handshake");
      if (!item.contrib) hit("block without beats drained");
      if (item.zero) hit("zero block drained");
      unit.next_block = item.block + 1;
      if (item.last || unit.next_block >= unit.blocks) begin
        draining = -1;
        units_done++;
        if (unit.split) begin
          if (last_release_at == cycle) hit("split slot done in the cycle of a release");
          unit.state = SLOT_FREEING;
          unit.freed_from = cycle;
        end else begin
          unit.state = SLOT_RELEASE;
          unit.release_at = cycle + longint'(release_delay);
        end
      end
    endfunction

    // Check a free report seen in cycle now
    function automatic void freed(int unsigned slot);
      simd_unit unit;
      unit = slot_units[slot];
      if (unit.state != SLOT_FREEING || cycle < unit.freed_from) begin
        fail($sformatf(
             "free report of slot %0d, which is %s (%0d of %0d beats sent, block %0d next)",
             slot,
             unit.state.name(),
             unit.sent,
             unit.beats,
             unit.next_block
             ));
        return;
      end
      frees++;
      freed_at[slot]   = cycle;
      slot_units[slot] = new(slot);
    endfunction

    // Release pulse driven for cycle at
    function automatic void released(int unsigned slot, longint at);
      slot_units[slot].state = SLOT_FREEING;
      slot_units[slot].freed_from = at;
      last_release_at = at;
    endfunction

    // Slots overdue for a free report or a drain
    function automatic void check_timeouts();
      foreach (slot_units[s]) begin
        if (slot_units[s].state == SLOT_DONE
            && cycle == slot_units[s].done_at + longint'(DrainTimeout)) begin
          fail($sformatf(
               "%s got its last beat in cycle %0d and has not drained for %0d cycles",
               slot_units[s].describe(),
               slot_units[s].done_at,
               DrainTimeout
               ));
        end
        if (slot_units[s].state == SLOT_FREEING
            && cycle == slot_units[s].freed_from + longint'(FreeTimeout)) begin
          fail($sformatf("no free report of slot %0d within %0d cycles", s, FreeTimeout));
        end
      end
    endfunction

    function automatic string summary();
      return $sformatf(
          {
            "%0d units, %0d beats, %0d blocks drained (%0d with beats),",
            " up to %0d beats per block, %0d frees, lanes %0d of %0d"
          },
          units_done,
          beats,
          blocks_drained,
          contrib_blocks,
          max_terms,
          frees,
          lanes_seen,
          lanes_expected
      );
    endfunction
  endclass

endpackage
