// Job control, status and event signals

interface gna_ctrl_if;
  import gna_pkg::*;

  // Pass control from gna_cmd
  pass_cfg_t        cfg;
  mem_cfg_t         mem_cfg;
  logic             pass_start;
  logic             stop;
  logic             test_mode;
  logic             ctrl_pending;

  // Idle reports
  logic             edge_idle;
  logic             sched_idle;
  logic             gather_idle;
  logic             simd_idle;
  logic             abc_idle;
  logic             comb_idle;
  logic             mem_rd_idle;
  logic             mem_wr_idle;

  // Data errors found by gna_edge
  logic             edge_err_valid;
  err_code_e        edge_err_code;
  addr_t            edge_err_addr;

  // AXI error responses captured by gna_mem, carried by the top
  logic             mem_err_valid;
  err_code_e        mem_err_code;
  client_e          mem_err_client;
  addr_t            mem_err_addr;

  // Tiles whose every output beat was accepted by gna_mem
  logic             comb_tile_done;

  // Performance events
  logic       [8:0] perf_lanes_active;
  logic             perf_rd_beat;
  rd_client_e       perf_rd_client;
  logic             perf_wr_beat;
  logic             perf_array_en;
  logic             perf_mac;
  logic             perf_weight_wait;
  logic             perf_win_hit;
  logic             perf_win_miss;

  modport cmd(
      output cfg, mem_cfg, pass_start, stop, ctrl_pending,
      input edge_idle, sched_idle, gather_idle, simd_idle, abc_idle, comb_idle,
      input mem_rd_idle, mem_wr_idle,
      input edge_err_valid, edge_err_code, edge_err_addr,
      input mem_err_valid, mem_err_code, mem_err_client, mem_err_addr,
      input comb_tile_done,
      input perf_lanes_active, perf_rd_beat, perf_rd_client, perf_wr_beat,
      input perf_array_en, perf_mac, perf_weight_wait, perf_win_hit, perf_win_miss
  );

  modport edge_unit(
      input cfg, pass_start, stop, test_mode,
      output edge_idle,
      output edge_err_valid, edge_err_code, edge_err_addr
  );

  modport sched(input cfg, pass_start, stop, test_mode, output sched_idle);

  modport gather(
      input cfg, pass_start, stop, test_mode,
      output gather_idle, perf_win_hit, perf_win_miss
  );

  modport simd(input cfg, pass_start, stop, test_mode, output simd_idle, perf_lanes_active);

  modport abc(input cfg, pass_start, stop, test_mode, output abc_idle);

  modport comb(
      input cfg, pass_start, stop, test_mode,
      output comb_idle, comb_tile_done, perf_array_en, perf_mac, perf_weight_wait
  );

endinterface
