// Random and swept traffic and reference queue for one FIFO size

module gna_fifo_tb_lane #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4,
    parameter int unsigned Seed = 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic        [2:0] phase_i,
    output int unsigned       errors_o,
    output int unsigned       pops_o,
    output int unsigned       peak_o,
    output int unsigned       level_bins_o,
    output logic              sweep_done_o
);

  logic                         flush;
  logic                         push;
  logic        [     Width-1:0] wdata;
  logic                         full;
  logic                         pop;
  logic        [     Width-1:0] rdata;
  logic                         empty;
  logic        [CountWidth-1:0] count;

  logic        [     Width-1:0] expected[$];
  int unsigned                  state;

  // Operations of the sweep at each fill level: both, both, both, none, pop, push, both,
  // none, push, pop, both, both
  localparam int unsigned PatternLength = 12;
  localparam logic [1:0] OpNone = 2'd0;
  localparam logic [1:0] OpPush = 2'd1;
  localparam logic [1:0] OpPop = 2'd2;
  localparam logic [1:0] OpBoth = 2'd3;
  localparam logic [PatternLength-1:0][1:0] Pattern = {
    OpBoth, OpBoth, OpPop, OpPush, OpNone, OpBoth, OpPush, OpPop, OpNone, OpBoth, OpBoth, OpBoth
  };

  logic                  sweep_started;
  logic                  sweep_up;
  int unsigned           sweep_level;
  int unsigned           sweep_step;
  logic        [Depth:0] seen_both;
  logic        [Depth:0] seen_push;
  logic        [Depth:0] seen_pop;

  gna_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .push_i (push),
      .wdata_i(wdata),
      .full_o (full),
      .pop_i  (pop),
      .rdata_o(rdata),
      .empty_o(empty),
      .count_o(count)
  );

  // Draw the next pseudo-random word
  function automatic int unsigned next_random(int unsigned value);
    return value * 32'd1664525 + 32'd1013904223;
  endfunction

  // Push and pop rates per phase, in percent: fill, drain, full rate, mixed, flushes
  function automatic int unsigned push_rate(logic [2:0] phase);
    case (phase)
      3'd0: return 90;
      3'd1: return 10;
      3'd2: return 100;
      3'd3: return 50;
      default: return 60;
    endcase
  endfunction

  function automatic int unsigned pop_rate(logic [2:0] phase);
    case (phase)
      3'd0: return 10;
      3'd1: return 90;
      3'd2: return 100;
      3'd3: return 50;
      default: return 40;
    endcase
  endfunction

  // Drive random requests, pushing while full only together with a pop
  always_ff @(negedge clk_i) begin
    if (!rst_ni) begin
      state         <= Seed;
      push          <= 1'b0;
      pop           <= 1'b0;
      flush         <= 1'b0;
      wdata         <= '0;
      sweep_started <= 1'b0;
      sweep_up      <= 1'b1;
      sweep_level   <= 0;
      sweep_step    <= 0;
      sweep_done_o  <= 1'b0;
    end else if (phase_i == 3'd5) begin
      int unsigned size;
      logic want_push;
      logic want_pop;
      size = expected.size();
      want_push = 1'b0;
      want_pop = 1'b0;
      state <= next_random(state);
      wdata <= Width'({Width / 32 + 1{next_random(state)}});
      flush <= !sweep_started;

      // Walk the fill level up to full and back to empty, running the pattern at each level
      if (!sweep_started) begin
        sweep_started <= 1'b1;
      end else if (!sweep_done_o) begin
        if (size < sweep_level) begin
          want_push = 1'b1;
        end else if (size > sweep_level) begin
          want_pop = 1'b1;
        end else begin
          want_push = Pattern[sweep_step][0];
          want_pop  = Pattern[sweep_step][1];
          if (sweep_step == PatternLength - 1) begin
            sweep_step <= 0;
            if (sweep_up && (sweep_level == Depth)) begin
              sweep_up    <= 1'b0;
              sweep_level <= Depth - 1;
            end else if (sweep_up) begin
              sweep_level <= sweep_level + 1;
            end else if (sweep_level == 0) begin
              sweep_done_o <= 1'b1;
            end else begin
              sweep_level <= sweep_level - 1;
            end
          end else begin
            sweep_step <= sweep_step + 1;
          end
        end
      end

      // Keep to the port rules: no pop while empty, no push while full without a pop
      pop  <= want_pop && (size != 0);
      push <= want_push && ((size < Depth) || (want_pop && (size != 0)));
    end else begin
      int unsigned draw;
      logic [Width-1:0] word;
      logic take;
      draw = next_random(state);
      word = '0;
      for (int unsigned i = 0; i < Width; i += 32) begin
        draw = next_random(draw);
        word = (word << 32) | Width'(draw);
      end
      state <= next_random(draw);
      take = !empty && (((draw >> 16) % 100) < pop_rate(phase_i));
      push  <= (!full || take) && (((draw >> 8) % 100) < push_rate(phase_i));
      pop   <= take;
      flush <= (phase_i == 3'd4) && (((draw >> 4) % 97) == 0);
      wdata <= word;
    end
  end

  // Compare the ports with the reference queue, then update it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected.delete();
      errors_o  <= 0;
      pops_o    <= 0;
      peak_o    <= 0;
      seen_both <= '0;
      seen_push <= '0;
      seen_pop  <= '0;
    end else begin
      // Note the operation at each fill level
      if (!flush && push && pop) begin
        seen_both[expected.size()] <= 1'b1;
      end else if (!flush && push) begin
        seen_push[expected.size()] <= 1'b1;
      end else if (!flush && pop) begin
        seen_pop[expected.size()] <= 1'b1;
      end

      if (32'(count) != expected.size()) begin
        $display("ERROR %m: count %0d, expected %0d", count, expected.size());
        errors_o <= errors_o + 1;
      end
      if (empty != (expected.size() == 0) || full != (expected.size() == Depth)) begin
        $display("ERROR %m: empty %0b full %0b with %0d entries", empty, full, expected.size());
        errors_o <= errors_o + 1;
      end
      if (expected.size() != 0 && rdata !== expected[0]) begin
        $display("ERROR %m: head %h, expected %h", rdata, expected[0]);
        errors_o <= errors_o + 1;
      end
      if (flush) begin
        expected.delete();
      end else begin
        if (pop && expected.size() != 0) begin
          void'(expected.pop_front());
          pops_o <= pops_o + 1;
        end
        if (push && (expected.size() < Depth)) begin
          expected.push_back(wdata);
        end
      end
      if (expected.size() > peak_o) begin
        peak_o <= expected.size();
      end
    end
  end

  // Count the level bins reached: push and pop together at 1 to Depth, push alone at 0 to
  // Depth - 1 and pop alone at 1 to Depth
  int unsigned both_bins;
  int unsigned push_bins;
  int unsigned pop_bins;

  assign both_bins = $countones(seen_both[Depth:1]);
  assign push_bins = $countones(seen_push[Depth-1:0]);
  assign pop_bins = $countones(seen_pop[Depth:1]);
  assign level_bins_o = both_bins + push_bins + pop_bins;

endmodule
