// Batch control between the subgraph command unit and its units

interface gna_sg_ctrl_if;
  import gna_subgraph_pkg::*;

  // Batch control from the command unit
  logic                        start;
  batch_config_t               cfg;
  // Held until the next start. A unit's outputs may stay valid in its first
  // cycle, and the receiving unit drops what it takes then.
  logic                        stop;
  logic                        finish;
  logic                        batch_end;
  logic                        test_mode;

  // Hops whose every result the table has presented, and n(h) of each
  logic          [        2:0] hops_done;
  vertex_count_t [MaxHops:0]   hop_ids;

  // Idle reports
  logic                        walk_idle;
  logic                        fetch_idle;
  logic                        write_idle;

  modport cmd(
      output start, cfg, stop, finish, batch_end, hops_done, hop_ids,
      input walk_idle, fetch_idle, write_idle
  );

  modport walk(input start, cfg, stop, test_mode, hops_done, hop_ids, output walk_idle);

  modport fetch(input start, cfg, stop, test_mode, output fetch_idle);

  modport unit(input start, cfg, stop, finish, batch_end, test_mode);

endinterface
