// Interrupt monitor

module gna_tb_irq_monitor
  import gna_pkg::AddrWidth;
  import gna_pkg::AxiIdWidth;
  import gna_pkg::BeatWidth;
  import gna_pkg::ApbAddrWidth;
  import gna_pkg::ApbDataWidth;
  import gna_tb_pkg::*;
#(
    parameter logic [7:0] DescriptorLength = 8'd3,
    parameter logic [AddrWidth-1:0] StatusBeatOffset = AddrWidth'('hC0),
    parameter int unsigned DescriptorAlignWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic irq_i,

    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic [ApbDataWidth-1:0] pwdata_i,
    input logic                    pready_i,
    input logic [ApbDataWidth-1:0] prdata_i,

    input logic [AxiIdWidth-1:0] arid_i,
    input logic [ AddrWidth-1:0] araddr_i,
    input logic [           7:0] arlen_i,
    input logic                  arvalid_i,
    input logic                  arready_i,
    input logic [AxiIdWidth-1:0] rid_i,
    input logic [           1:0] rresp_i,
    input logic                  rlast_i,
    input logic                  rvalid_i,
    input logic                  rready_i,
    input logic [ AddrWidth-1:0] awaddr_i,
    input logic [           7:0] awlen_i,
    input logic                  awvalid_i,
    input logic                  awready_i,
    input logic [ BeatWidth-1:0] wdata_i,
    input logic                  wlast_i,
    input logic                  wvalid_i,
    input logic                  wready_i,
    input logic [           1:0] bresp_i,
    input logic                  bvalid_i,
    input logic                  bready_i,

    output int unsigned rises_o,
    output int unsigned done_sets_o,
    output int unsigned error_sets_o,
    output int unsigned reads_checked_o
);

  localparam logic [ApbAddrWidth-1:0] IrqStatusOffset = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] IrqEnableOffset = 12'h010;
  localparam int unsigned Causes = 2;
  localparam int unsigned DoneBit = 0;
  localparam int unsigned ErrorBit = 1;

  // A bit may be set up to 8 cycles after its handshake and shows at irq_o in the cycle after
  // it is set, so the ninth sample after the handshake must show it.
  localparam longint unsigned SetLatency = 8;
  localparam longint unsigned SetDeadline = SetLatency + 1;

  // Status word within the status record's beat
  localparam int unsigned StatusWordBit = 256;
  localparam int unsigned ErrorCodeWidth = 4;

  typedef enum logic [1:0] {
    JobIdle,
    JobFetch,
    JobRun
  } job_state_e;

  // Completed APB accesses to the interrupt registers
  logic completion;
  logic enable_write;
  logic status_write;
  logic status_read;

  assign completion   = psel_i === 1'b1 && penable_i === 1'b1 && pready_i === 1'b1;
  assign enable_write = completion && pwrite_i === 1'b1 && paddr_i == IrqEnableOffset;
  assign status_write = completion && pwrite_i === 1'b1 && paddr_i == IrqStatusOffset;
  assign status_read  = completion && pwrite_i === 1'b0 && paddr_i == IrqStatusOffset;

  // AXI handshakes
  logic read_address;
  logic read_beat;
  logic write_address;
  logic write_last;
  logic write_response;

  assign read_address   = arvalid_i === 1'b1 && arready_i === 1'b1;
  assign read_beat      = rvalid_i === 1'b1 && rready_i === 1'b1;
  assign write_address  = awvalid_i === 1'b1 && awready_i === 1'b1;
  assign write_last     = wvalid_i === 1'b1 && wready_i === 1'b1 && wlast_i === 1'b1;
  assign write_response = bvalid_i === 1'b1 && bready_i === 1'b1;

  // Predicted registers. A bit is known or unknown, and a set may be on its way with a
  // deadline. A set is uncertain when a write of one cleared the bit within its window,
  // because the clear may have come before or after it.
  logic [Causes-1:0] enable;
  logic [Causes-1:0] known;
  logic [Causes-1:0] value;
  logic [Causes-1:0] set_pending;
  logic [Causes-1:0] set_certain;
  longint unsigned set_deadline[Causes];

  // Job of the ring as seen at the ports
  job_state_e job_state;
  logic [AddrWidth-1:0] descriptor;
  logic [AxiIdWidth-1:0] fetch_id;
  logic fetch_failed;
  bit write_is_status[$];
  logic [ErrorCodeWidth-1:0] write_code[$];

  longint unsigned cycle;
  logic mismatch_q;
  logic irq_before;

  initial begin
    cycle = 0;
    mismatch_q = 1'b0;
    irq_before = 1'b0;
    rises_o = 0;
    done_sets_o = 0;
    error_sets_o = 0;
    reads_checked_o = 0;
  end

  function automatic void clear_prediction();
    enable = '0;
    known = '1;
    value = '0;
    set_pending = '0;
    set_certain = '0;
    job_state = JobIdle;
    write_is_status.delete();
    write_code.delete();
  endfunction

  initial clear_prediction();

  // Values each bit can hold in the current cycle
  function automatic logic [Causes-1:0] can_be_one();
    return (~known | value) | set_pending;
  endfunction

  function automatic logic [Causes-1:0] can_be_zero();
    return ~known | ~value;
  endfunction

  // One character per bit, from the highest: 0, 1, x unknown, s set due, u set due after a clear
  function automatic string describe();
    string text;
    text = "";
    for (int b = Causes - 1; b >= 0; b--) begin
      if (set_pending[b]) text = {text, set_certain[b] ? "s" : "u"};
      else if (!known[b]) text = {text, "x"};
      else text = {text, value[b] ? "1" : "0"};
    end
    return text;
  endfunction

  function automatic void start_set(int unsigned bit_index);
    if (!set_pending[bit_index] || !set_certain[bit_index]) begin
      set_pending[bit_index]  = 1'b1;
      set_certain[bit_index]  = 1'b1;
      set_deadline[bit_index] = cycle + SetDeadline;
    end
    if (bit_index == DoneBit) done_sets_o++;
    else error_sets_o++;
  endfunction

  // The prediction changes in place within the cycle, so the blocking updates are meant.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    logic [Causes-1:0] one;
    logic [Causes-1:0] zero;
    logic [Causes-1:0] drivers;
    logic must_high;
    logic may_high;
    logic mismatch;
    logic is_status;
    logic [ErrorCodeWidth-1:0] code;

    mismatch = 1'b0;
    if (rst_ni !== 1'b1) begin
      // The block is in reset from the moment the pin falls
      if (irq_i !== 1'b0) begin
        mismatch = 1'b1;
        if (!mismatch_q)
          tb_error($sformatf("irq_o is %b at cycle %0d with rst_ni low", irq_i, cycle));
      end
      clear_prediction();
    end else begin
      // Land the sets whose time is up
      for (int b = 0; b < Causes; b++) begin
        if (set_pending[b] && cycle >= set_deadline[b]) begin
          known[b] = set_certain[b];
          value[b] = 1'b1;
          set_pending[b] = 1'b0;
        end
      end

      // Check irq_o against IRQ_STATUS & IRQ_ENABLE
      one = can_be_one();
      zero = can_be_zero();
      must_high = (enable & ~zero) != '0;
      may_high = (enable & one) != '0;
      if ($isunknown(irq_i) || (must_high && !irq_i) || (!may_high && irq_i)) begin
        mismatch = 1'b1;
        if (!mismatch_q)
          tb_error($sformatf(
                   "irq_o is %b at cycle %0d, IRQ_STATUS predicted %s under IRQ_ENABLE %b",
                   irq_i,
                   cycle,
                   describe(),
                   enable
                   ));
      end

      // Check a read of IRQ_STATUS, then take its bits as known
      if (status_read) begin
        reads_checked_o++;
        if ($isunknown(
                prdata_i[Causes-1:0]
            ) || (prdata_i[Causes-1:0] & ~one) != '0 || (~prdata_i[Causes-1:0] & ~zero) != '0) begin
          tb_error($sformatf(
                   "IRQ_STATUS read 0x%0h at cycle %0d, predicted %s",
                   prdata_i[Causes-1:0],
                   cycle,
                   describe()
                   ));
        end else begin
          known = '1;
          value = prdata_i[Causes-1:0];
          set_pending = set_pending & ~prdata_i[Causes-1:0];
        end
      end

      // Learn from irq_o where it is decided by the enabled bits that can be one. A low
      // irq_o shows each enabled bit clear, and a high one an only candidate set.
      if (!mismatch) begin
        drivers = enable & can_be_one();
        if (!irq_i) begin
          known = known | enable;
          value = value & ~enable;
        end else if ($countones(drivers) == 1) begin
          known = known | drivers;
          value = value | drivers;
          set_pending = set_pending & ~drivers;
        end
      end

      // Register writes take effect from the next cycle
      if (enable_write) enable = pwdata_i[Causes-1:0];
      if (status_write) begin
        for (int b = 0; b < Causes; b++) begin
          if (pwdata_i[b] === 1'b1) begin
            known[b] = 1'b1;
            value[b] = 1'b0;
            set_certain[b] = 1'b0;
          end
        end
      end

      // Write response of the oldest write burst, the status record's setting a bit
      if (write_response) begin
        if (write_is_status.size() == 0 || write_code.size() == 0) begin
          tb_error($sformatf("write response at cycle %0d without a write burst", cycle));
        end else begin
          is_status = write_is_status.pop_front();
          code = write_code.pop_front();
          if (is_status) begin
            start_set((bresp_i[1] === 1'b1 || code !== '0) ? ErrorBit : DoneBit);
            job_state = JobIdle;
          end
        end
      end

      // Descriptor beats, the last of a failed fetch setting ERROR
      if (job_state == JobFetch && read_beat && rid_i == fetch_id) begin
        if (rresp_i[1] !== 1'b0) fetch_failed = 1'b1;
        if (rlast_i === 1'b1) begin
          if (fetch_failed) begin
            start_set(ErrorBit);
            job_state = JobIdle;
          end else begin
            job_state = JobRun;
          end
        end
      end

      // The first read while no job runs is the fetch of the next descriptor
      if (job_state == JobIdle && read_address) begin
        if (arlen_i != DescriptorLength || araddr_i[DescriptorAlignWidth-1:0] != '0)
          tb_error($sformatf(
                   "read 0x%010h of %0d beats at cycle %0d is no descriptor fetch",
                   araddr_i,
                   int'(arlen_i) + 1,
                   cycle
                   ));
        descriptor = araddr_i;
        fetch_id = arid_i;
        fetch_failed = 1'b0;
        job_state = JobFetch;
      end

      // Write bursts in order, with the status word of each last beat
      if (write_address)
        write_is_status.push_back(
            job_state == JobRun && awlen_i == '0 && awaddr_i == descriptor + StatusBeatOffset);
      if (write_last) write_code.push_back(wdata_i[StatusWordBit+:ErrorCodeWidth]);
    end

    // Count rising edges out of reset
    if (rst_ni === 1'b1 && irq_i === 1'b1 && !irq_before) rises_o++;
    irq_before = irq_i === 1'b1;

    mismatch_q = mismatch;
    cycle++;
  end
  /* verilator lint_on BLKSEQ */

endmodule
