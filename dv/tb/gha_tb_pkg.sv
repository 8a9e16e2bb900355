// Galago-HA testbench models: caches, mesh, memory image and port checks
`include "gha_defs.vh"

package gha_tb_pkg;

  localparam int MAX_REQ = 16;
  localparam int HTID_NUM = 128;

  typedef logic [`GHA_LINE_W-1:0] line_t;
  typedef logic [`GHA_LINE_BYTES*8-1:0] line_data_t;
  typedef logic [`GHA_DATA_W-1:0] beat_t;

  // message classes
  localparam logic [1:0] CLS_REQ = 2'd0;
  localparam logic [1:0] CLS_SNP = 2'd1;
  localparam logic [1:0] CLS_RSP = 2'd2;
  localparam logic [1:0] CLS_DAT = 2'd3;

  // One flit of any class. Fields a class does not carry stay zero.
  typedef struct packed {
    logic [1:0] cls;
    logic [4:0] opcode;
    logic [3:0] src;
    logic [3:0] tgt;
    logic [`GHA_TXN_W-1:0] txn;
    logic [`GHA_HTID_W-1:0] htid;
    logic [`GHA_QOS_W-1:0] qos;
    logic [`GHA_ADDR_W-1:0] addr;
    logic [`GHA_ATOP_W-1:0] atomic_op;
    logic [`GHA_ATSIZE_W-1:0] size;
    logic [`GHA_STATE_W-1:0] state;
    logic [`GHA_ACKCNT_W-1:0] ack_cnt;
    logic fwd;
    logic [`GHA_ERR_W-1:0] err;
    logic with_data;
    logic pass_dirty;
    logic from_buf;
    logic beat;
    logic [`GHA_DATA_W-1:0] data;
    logic [`GHA_BE_W-1:0] be;
    logic poison;
    logic [3:0] fwd_id;
    logic [`GHA_TXN_W-1:0] fwd_txn;
    logic ack_to_req;
    logic stash_valid;
    logic [3:0] stash_tgt;
  } flit_t;

  // Run-time knobs. Tests set them before traffic starts.
  typedef struct {
    int n_req;
    int set_w;
    int sweep_cycles;
    // requesters that enter the domain after reset
    logic [MAX_REQ-1:0] online_mask;
    // mesh latency in cycles, per message, each class on its own
    int lat_min;
    int lat_max;
    // percent of cycles an inbound class of the home is held back
    int home_in_stall_pct;
    // percent of cycles an outbound credit return is held back
    int crd_stall_pct;
    // flits the mesh buffers for each outbound class of the home
    int out_credits;
    int snp_delay_min;
    int snp_delay_max;
    // random traffic
    int traffic_pct;
    int miss_queue;
    int evict_buffers;
    int capacity;
    int line_pool;
    longint unsigned line_base;
    bit random_lines;
    int pct_store;
    int pct_evict;
    int pct_silent_drop;
    int pct_io_write;
    int pct_clean;
    int pct_upgrade_hold;
    // percent of random accesses sent as atomics, and of those malformed
    int pct_atomic;
    int pct_atomic_malformed;
    // percent of random accesses sent as stash requests, and how a target answers
    int pct_stash;
    int stash_pull_pct;
    int stash_buffers;
    int watchdog;
  } config_t;

  config_t cfg;
  longint unsigned cycle;
  int error_count;
  bit quiet;

  // statistics
  longint unsigned stat_requests;
  longint unsigned stat_completions;
  longint unsigned stat_loads_checked;
  longint unsigned stat_stores;
  longint unsigned last_progress;

  function automatic void set_defaults(int n_req, int set_w);
    cfg.n_req = n_req;
    cfg.set_w = set_w;
    cfg.sweep_cycles = 1 << (set_w - 2);
    cfg.online_mask = '1;
    cfg.lat_min = 2;
    cfg.lat_max = 12;
    cfg.home_in_stall_pct = 0;
    cfg.crd_stall_pct = 0;
    cfg.out_credits = 8;
    cfg.snp_delay_min = 0;
    cfg.snp_delay_max = 8;
    cfg.traffic_pct = 0;
    cfg.miss_queue = 4;
    cfg.evict_buffers = 2;
    cfg.capacity = 32;
    cfg.line_pool = 64;
    cfg.line_base = 64'h1000;
    cfg.random_lines = 0;
    cfg.pct_store = 40;
    cfg.pct_evict = 10;
    cfg.pct_silent_drop = 50;
    cfg.pct_io_write = 3;
    cfg.pct_clean = 3;
    cfg.pct_upgrade_hold = 0;
    cfg.pct_atomic = 0;
    cfg.pct_atomic_malformed = 0;
    cfg.pct_stash = 0;
    cfg.stash_pull_pct = 70;
    cfg.stash_buffers = 2;
    cfg.watchdog = 20000;
  endfunction

  // A broken run stops after this many errors, to keep its log readable.
  int error_limit = 40;

  function automatic void tb_error(string msg);
    error_count++;
    $error("cycle %0d: %s", cycle, msg);
    if (error_count >= error_limit) begin
      $display("TEST FAILED: stopped after %0d errors", error_count);
      $finish;
    end
  endfunction

  function automatic void note(string msg);
    if (!quiet) $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic line_data_t random_line_data();
    line_data_t value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic string state_name(logic [2:0] state);
    case (state)
      `GHA_ST_I: return "I";
      `GHA_ST_S: return "S";
      `GHA_ST_E: return "E";
      `GHA_ST_O: return "O";
      `GHA_ST_M: return "M";
      default: return "?";
    endcase
  endfunction

  function automatic bit is_owner_state(logic [2:0] state);
    return state == `GHA_ST_E || state == `GHA_ST_M || state == `GHA_ST_O;
  endfunction

  // set and bank of a line as the specification folds it
  function automatic int set_of(line_t line);
    logic [`GHA_LINE_W-1:0] tag;
    int set;
    int mask;
    mask = (1 << cfg.set_w) - 1;
    tag = line >> cfg.set_w;
    set = int'(line) & mask;
    while (tag != 0) begin
      set = set ^ (int'(tag) & mask);
      tag = tag >> cfg.set_w;
    end
    return set;
  endfunction

  `include "gha_tb_regs.svh"
  `include "gha_tb_memory.svh"
  `include "gha_tb_atomic.svh"
  `include "gha_tb_stash.svh"
  `include "gha_tb_port_check.svh"
  `include "gha_tb_cache.svh"
  `include "gha_tb_mesh.svh"
  `include "gha_tb_env.svh"
  `include "gha_tb_atomic_env.svh"
  `include "gha_tb_dbg_model.svh"

endpackage
