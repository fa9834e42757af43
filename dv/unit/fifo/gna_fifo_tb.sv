// FIFO unit test in both arrangements

module gna_fifo_tb;

  localparam int unsigned PhaseCycles = 3000;
  localparam int unsigned Phases = 6;
  localparam int unsigned Lanes = 4;

  logic clk;
  logic rst_n;
  logic [2:0] phase;
  int unsigned errors[Lanes];
  int unsigned pops[Lanes];
  int unsigned peak[Lanes];
  int unsigned level_bins[Lanes];
  logic [Lanes-1:0] swept;
  int unsigned depths[Lanes] = '{32, 64, 8, 5};
  int unsigned total_errors;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Check assertions from the second clock edge. Before the first edge the
  // registers are unknown, and the RAM wrapper's checker, which sees no reset,
  // takes them for a bad access.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // Flip-flop arrangement
  gna_fifo_tb_lane #(
      .Width(37),
      .Depth(32),
      .Seed (11)
  ) u_small (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .phase_i     (phase),
      .errors_o    (errors[0]),
      .pops_o      (pops[0]),
      .peak_o      (peak[0]),
      .level_bins_o(level_bins[0]),
      .sweep_done_o(swept[0])
  );

  // RAM arrangement at the sizes of the write-back row and bypass FIFOs
  gna_fifo_tb_lane #(
      .Width(293),
      .Depth(64),
      .Seed (23)
  ) u_row (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .phase_i     (phase),
      .errors_o    (errors[1]),
      .pops_o      (pops[1]),
      .peak_o      (peak[1]),
      .level_bins_o(level_bins[1]),
      .sweep_done_o(swept[1])
  );

  gna_fifo_tb_lane #(
      .Width(550),
      .Depth(8),
      .Seed (37)
  ) u_bypass (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .phase_i     (phase),
      .errors_o    (errors[2]),
      .pops_o      (pops[2]),
      .peak_o      (peak[2]),
      .level_bins_o(level_bins[2]),
      .sweep_done_o(swept[2])
  );

  // RAM arrangement at a depth that is not a power of two
  gna_fifo_tb_lane #(
      .Width(1024),
      .Depth(5),
      .Seed (41)
  ) u_odd (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .phase_i     (phase),
      .errors_o    (errors[3]),
      .pops_o      (pops[3]),
      .peak_o      (peak[3]),
      .level_bins_o(level_bins[3]),
      .sweep_done_o(swept[3])
  );

  initial begin
    $display("gna_fifo_tb: start");
    rst_n = 1'b0;
    phase = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int p = 0; p < Phases; p++) begin
      phase <= 3'(p);
      repeat (PhaseCycles) @(posedge clk);
      $display("[phase %0d] pops %0d %0d %0d %0d, errors %0d %0d %0d %0d", p, pops[0], pops[1],
               pops[2], pops[3], errors[0], errors[1], errors[2], errors[3]);
    end
    total_errors = 0;
    for (int i = 0; i < Lanes; i++) begin
      total_errors += errors[i];
      if (peak[i] == 0 || pops[i] == 0) begin
        $display("ERROR lane %0d saw no traffic", i);
        total_errors++;
      end
    end
    $display("peak occupancy %0d/32 %0d/64 %0d/8 %0d/5", peak[0], peak[1], peak[2], peak[3]);
    if (peak[0] != 32 || peak[1] != 64 || peak[2] != 8 || peak[3] != 5) begin
      $display("ERROR a FIFO never filled");
      total_errors++;
    end
    for (int i = 0; i < Lanes; i++) begin
      $display("lane %0d: %0d of %0d level bins, sweep %s", i, level_bins[i], 3 * depths[i],
               swept[i] ? "done" : "not done");
      if (level_bins[i] != 3 * depths[i] || !swept[i]) begin
        $display("ERROR lane %0d missed a fill level or its sweep", i);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $display("FAIL gna_fifo_tb: %0d errors", total_errors);
      $fatal(1);
    end
    $display("PASS gna_fifo_tb");
    $finish;
  end

endmodule
