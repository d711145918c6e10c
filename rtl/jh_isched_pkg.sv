// Iteration scheduler types and timing

package jh_isched_pkg;

  import jh_pkg::*;

  localparam int unsigned TIMER_W = 12;
  localparam int unsigned AGE_W = 15;
  localparam int unsigned AGE_MAX = (1 << AGE_W) - 1;
  localparam int unsigned STOP_MARGIN = 8;
  localparam int unsigned BOUNDARY_CLOCKS = 2;
  localparam int unsigned SOLO_FROM = 8;
  localparam int unsigned PROBE_ITERATIONS = 2;
  localparam int unsigned BESIDE_HEAVY = 7;
  localparam int unsigned WINDOW_LOAD = 10;
  localparam int unsigned EXTENDED_BUDGET = (1 << ITER_W) - 1;
  localparam int unsigned MAX_ROWS = 16;

  // Padded pass lengths and gate spacing
  function automatic int unsigned siso_clocks(jh_build_e build);
    case (build)
      BUILD_LARGE: return 1150;
      BUILD_SMALL: return 2300;
      default:     return 6;
    endcase
  endfunction

  function automatic int unsigned dec_clocks(jh_build_e build);
    case (build)
      BUILD_LARGE: return 660;
      BUILD_SMALL: return 1320;
      default:     return 4;
    endcase
  endfunction

  function automatic int unsigned gate_clocks(jh_build_e build);
    case (build)
      BUILD_LARGE: return 4480;
      BUILD_SMALL: return 8960;
      default:     return 24;
    endcase
  endfunction

  function automatic int unsigned drain_clocks(jh_build_e build);
    return (build == BUILD_PROOF) ? 4 : 960;
  endfunction

  function automatic int unsigned table_rows(jh_build_e build);
    return (build == BUILD_PROOF) ? 4 : MAX_ROWS;
  endfunction

  function automatic int unsigned iter_span(jh_build_e build);
    return 2 * (siso_clocks(build) + BOUNDARY_CLOCKS);
  endfunction

  function automatic int unsigned slot_stop_age(jh_build_e build);
    int signed age;
    age = int'(gate_clocks(build)) - int'(iter_span(build)) - int'(STOP_MARGIN);
    return (age > 0) ? age : 0;
  endfunction

  function automatic int unsigned entry_stop_age(jh_build_e build);
    int signed age;
    age = int'(slot_stop_age(build)) - int'(drain_clocks(build));
    return (age > 0) ? age : 0;
  endfunction

  // Stop ages of a pass that can run alone
  function automatic int unsigned alone_slot_stop_age(jh_build_e build);
    int signed age;
    age = int'(gate_clocks(build)) - int'(siso_clocks(build) + dec_clocks(build)) -
        int'(2 * BOUNDARY_CLOCKS + STOP_MARGIN);
    return (age > 0) ? age : 0;
  endfunction

  function automatic int unsigned alone_entry_stop_age(jh_build_e build);
    int signed age;
    age = int'(alone_slot_stop_age(build)) - int'(drain_clocks(build));
    return (age > 0) ? age : 0;
  endfunction

  typedef enum logic [2:0] {
    ROW_ARRIVING = 3'd0,
    ROW_WAITING  = 3'd1,
    ROW_ACTIVE   = 3'd2,
    ROW_DONE     = 3'd3,
    ROW_MERGING  = 3'd4
  } jh_row_state_e;

  typedef enum logic [1:0] {
    LOOP_OPEN  = 2'd0,
    LOOP_RUN   = 2'd1,
    LOOP_CLOSE = 2'd2
  } jh_loop_state_e;

  // One sector in the table
  typedef struct packed {
    jh_row_state_e    state;
    jh_tag_t          tag;
    logic [LBA_W-1:0] lba;
    jh_pset_id_t      pset;
    logic             extended;
    logic             combine;
    logic             combined;
    logic [1:0]       reads;
    logic             stored;
    jh_slot_t         slot;
    jh_entry_t        entry;
    jh_ctx_t          llr_context;
    logic             next_dec;
    jh_code_e         code;
    jh_exit_e         exit_reason;
    logic             budget_hit;
    jh_iter_t         iterations;
    logic [10:0]      unsatisfied;
    logic             sync_found;
    logic             sync_missed;
    logic             secondary_sync;
    logic             asperity;
    logic             aborted;
    logic             memory_corrected;
    logic             timing_lost;
  } jh_row_t;

endpackage
