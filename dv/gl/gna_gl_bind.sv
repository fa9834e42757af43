// Known-output check on the testbench's top

bind gna_tb gna_gl_known_check u_gl_known_check (
    .clk_i    (clk),
    .rst_ni   (rst_ni),
    .irq_i    (irq),
    .pready_i (pready),
    .pslverr_i(pslverr),
    .arvalid_i(arvalid),
    .rready_i (rready),
    .awvalid_i(awvalid),
    .wvalid_i (wvalid),
    .bready_i (bready)
);
