// Memory manager control and events

interface gna_mem_ctrl_if #(
    parameter int unsigned NumReaders = 4
);
  import gna_pkg::*;

  localparam int unsigned ReaderWidth = $clog2(NumReaders);
  localparam int unsigned IdCountWidth = $clog2(NumReadIds + 1);

  // Settings from the command unit
  logic                                            stop;
  logic                                            test_mode;
  logic      [  NumReaders-1:0][MemShareWidth-1:0] rd_share;
  logic      [  MemWriters-1:0][MemShareWidth-1:0] wr_share;
  logic      [  NumReaders-1:0][MemQuotaWidth-1:0] rd_quota;

  // Idle reports
  logic                                            rd_idle;
  logic                                            wr_idle;

  // AXI error responses
  logic                                            err_valid;
  err_code_e                                       err_code;
  client_e                                         err_client;
  addr_t                                           err_addr;
  read_tag_t                                       err_tag;

  // Read IDs and transfer events
  logic      [IdCountWidth-1:0]                    ids_in_use;
  logic                                            rd_addr_valid;
  logic      [ ReaderWidth-1:0]                    rd_addr_client;
  logic                                            rd_beat_valid;
  logic      [ ReaderWidth-1:0]                    rd_beat_client;
  logic                                            wr_beat_valid;

  modport cmd(
      output stop, rd_share, wr_share, rd_quota,
      input rd_idle, wr_idle,
      input err_valid, err_code, err_client, err_addr, err_tag,
      input ids_in_use, rd_addr_valid, rd_addr_client, rd_beat_valid, rd_beat_client, wr_beat_valid
  );

  modport mem(
      input stop, test_mode, rd_share, wr_share, rd_quota,
      output rd_idle, wr_idle,
      output err_valid, err_code, err_client, err_addr, err_tag,
      output ids_in_use, rd_addr_valid, rd_addr_client, rd_beat_valid, rd_beat_client, wr_beat_valid
  );

endinterface
