// Memory manager unit testbench

module gna_mem_tb;

  logic four_done;
  logic three_done;

  // Run the shapes of gna_top and of the subgraph engine side by side
  gna_mem_tb_bench #(.NumReaders(4)) u_four (.done_o(four_done));

  gna_mem_tb_bench #(.NumReaders(3)) u_three (.done_o(three_done));

  initial begin
    wait (four_done === 1'b1 && three_done === 1'b1);
    $display("PASS gna_mem_tb: 4 and 3 readers");
    $finish;
  end

endmodule
