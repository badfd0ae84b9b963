// Unit interfaces

// verilator lint_off DECLFILENAME
// The interfaces share one file so that every unit sees one definition.

// Group to collars, registered at the group output and at each collar input
interface nmb_tbus_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  logic                valid;
  logic [COLLAR_W-1:0] target;
  top_e                op;
  maddr_t              addr;
  desc_t               desc;
  tag_t                tag;

  modport group(output valid, target, op, addr, desc, tag);
  modport collar(input valid, target, op, addr, desc, tag);
endinterface

// Collar to group, OR-combined, so an idle collar drives zeros
interface nmb_rbus_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  logic                valid;
  logic [COLLAR_W-1:0] source;
  rkind_e              kind;
  logic                fail;
  word_t               map;
  tag_t                tag;

  modport collar(output valid, source, kind, fail, map, tag);
  modport group(input valid, source, kind, fail, map, tag);
endinterface

// Engine to fail log and analysis, one fail per cycle, no backpressure
interface nmb_fail_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  logic  valid;
  fail_t fail;
  logic  clear;

  modport engine(output valid, fail, clear);
  modport log(input valid, fail, clear);
  modport analysis(input valid, fail);
endinterface

// Engine to redundancy analysis, one analysis per job
interface nmb_bira_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  logic                start;
  logic [COLLAR_W-1:0] collar;
  repair_t             loaded;
  repair_t             kept;
  logic                finish;
  logic                done;
  verdict_e            verdict;
  repair_t             alloc;

  modport engine(output start, collar, loaded, kept, finish, input done, verdict, alloc);
  modport bira(input start, collar, loaded, kept, finish, output done, verdict, alloc);
endinterface

// Fail log read-out
interface nmb_diag_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  logic                   req_valid;
  diag_req_t              req;
  logic                   req_ready;
  logic                   rsp_valid;
  diag_rsp_t              rsp;
  logic [COLLARS_PER_GROUP-1:0] overflow;
  logic [COLLARS_PER_GROUP-1:0][JOB_FAILS_W-1:0] fails;

  modport reader(output req_valid, req, input req_ready, rsp_valid, rsp, overflow, fails);
  modport log(input req_valid, req, output req_ready, rsp_valid, rsp, overflow, fails);
endinterface

// Engine to signature unit, and the unit's compare check to the group safety unit.
// The engine forwards every read answer of a signature job in return order, and
// waits for done before its job result. The safety unit also sees done, so that a
// result without every chunk check is a missed check too.
interface nmb_sig_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  logic                   start;
  logic [COLLAR_W-1:0]    collar;
  sig_key_t               key;
  logic                   fold;
  logic [MISR_W-1:0]      answer;
  logic                   finish;
  logic                   abort;
  logic                   done;
  jres_code_e             outcome;

  logic                   check_valid;
  logic [SIG_CHUNK_W-1:0] check_diff;
  logic [SIG_CHUNK_W-1:0] check_mask;
  logic                   check_error;

  modport engine(output start, collar, key, fold, answer, finish, abort,
                 input done, outcome, check_error);
  modport misr(input start, collar, key, fold, answer, finish, abort,
               output done, outcome, check_valid, check_diff, check_mask);
  modport safe(input start, finish, abort, done, check_valid, check_diff, check_mask,
               output check_error);
endinterface

// Link node to group controller
interface nmb_job_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  logic      job_valid;
  job_t      job;
  logic      job_ready;

  logic      res_valid;
  jres_t     res;
  logic      res_ready;

  logic      dreq_valid;
  diag_req_t dreq;
  logic      dreq_ready;

  logic      drsp_valid;
  diag_rsp_t drsp;
  logic      drsp_ready;

  logic      ucode_valid;
  ucode_wr_t ucode;

  logic      infield_valid;
  infield_t  infield;

  logic      evt_valid;
  event_t    evt;
  logic      evt_ready;

  logic      sig_valid;
  sig_wr_t   sig;
  logic      sig_ready;

  logic      sreq_valid;
  sig_req_t  sreq;
  logic      sreq_ready;

  logic      srsp_valid;
  sig_rsp_t  srsp;
  logic      srsp_ready;

  logic      stop;
  logic      idle;

  modport node(
      output job_valid, job, res_ready, dreq_valid, dreq, drsp_ready, ucode_valid, ucode,
      infield_valid, infield, evt_ready, sig_valid, sig, sreq_valid, sreq, srsp_ready, stop,
      input job_ready, res_valid, res, dreq_ready, drsp_valid, drsp, evt_valid, evt, sig_ready,
      sreq_ready, srsp_valid, srsp, idle
  );
  modport group(
      input job_valid, job, res_ready, dreq_valid, dreq, drsp_ready, ucode_valid, ucode,
      infield_valid, infield, evt_ready, sig_valid, sig, sreq_valid, sreq, srsp_ready, stop,
      output job_ready, res_valid, res, dreq_ready, drsp_valid, drsp, evt_valid, evt, sig_ready,
      sreq_ready, srsp_valid, srsp, idle
  );
endinterface

// Scheduler to the central link endpoint
interface nmb_ring_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  logic                  dn_valid;
  logic [GROUP_W-1:0]    dn_group;
  dn_kind_e              dn_kind;
  logic [DN_W-1:0]       dn_payload;
  logic [NUM_GROUPS-1:0] dn_ready;
  logic [NUM_GROUPS-1:0] dn_ready_next;

  logic                  up_valid;
  logic [GROUP_W-1:0]    up_group;
  up_kind_e              up_kind;
  logic [UP_W-1:0]       up_payload;
  logic                  up_ready;

  logic [NUM_GROUPS-1:0] stop;
  logic [NUM_GROUPS-1:0] idle;
  logic [NUM_GROUPS-1:0] unreachable;

  modport sched(
      output dn_valid, dn_group, dn_kind, dn_payload, up_ready, stop,
      input dn_ready, dn_ready_next, up_valid, up_group, up_kind, up_payload, idle, unreachable
  );
  modport link(
      input dn_valid, dn_group, dn_kind, dn_payload, up_ready, stop,
      output dn_ready, dn_ready_next, up_valid, up_group, up_kind, up_payload, idle, unreachable
  );
  modport monitor(
      input dn_valid, dn_group, dn_kind, dn_payload, up_ready, stop, dn_ready, dn_ready_next,
      up_valid, up_group, up_kind, up_payload, idle, unreachable
  );
endinterface

// Host command queue and result FIFO to the scheduler
interface nmb_cmd_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  logic          cmd_valid;
  logic [63:0]   cmd;
  logic          cmd_killed;
  logic          cmd_ready;
  logic [3:0]    cmd_level;

  logic          abort;
  logic          status_req;

  logic          res_valid;
  logic [63:0]   res;
  logic          res_ready;
  logic [5:0]    res_level;

  logic          jtag_overflow;
  sched_status_t status;

  modport host(
      output cmd_valid, cmd, cmd_killed, cmd_level, abort, status_req, res_ready, res_level,
      jtag_overflow,
      input cmd_ready, res_valid, res, status
  );
  modport sched(
      input cmd_valid, cmd, cmd_killed, cmd_level, abort, status_req, res_ready, res_level,
      jtag_overflow,
      output cmd_ready, res_valid, res, status
  );
  modport monitor(
      input cmd_valid, cmd, cmd_killed, cmd_level, abort, status_req, res_ready, res_level,
      jtag_overflow, cmd_ready, res_valid, res, status
  );
endinterface

// Configuration registers, written by APB or by CONFIG commands
interface nmb_reg_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  // Setup cycle of every transfer, registered by the scheduler
  logic               setup;
  logic [PADDR_W-1:0] setup_addr;
  logic [31:0]        setup_data;

  logic               wr_valid;
  logic               wr_error;

  logic               rd_valid;
  logic [31:0]        rd_data;
  logic               rd_error;

  modport host(output setup, setup_addr, setup_data, wr_valid, rd_valid, input wr_error, rd_data, rd_error);
  modport sched(input setup, setup_addr, setup_data, wr_valid, rd_valid, output wr_error, rd_data, rd_error);
  modport monitor(input setup, setup_addr, setup_data, wr_valid, rd_valid, wr_error, rd_data, rd_error);
endinterface
// Scheduler to the repair unit: image port and operations
interface nmb_repair_if;
  import nmb_cfg::*;
  import nmb_pkg::*;

  logic             rd_valid;
  logic [MEM_W-1:0] rd_mem;
  logic             rd_ready;
  logic             rd_data_valid;
  image_t           rd_data;

  logic             wr_valid;
  logic [MEM_W-1:0] wr_mem;
  image_t           wr_data;
  logic             wr_ready;

  logic             op_valid;
  repair_op_e       op;
  logic             op_ready;
  logic             abort;
  logic             done;
  rcode_e           done_code;
  logic [31:0]      done_info;

  logic             ready;
  logic             error;

  // Memories whose signature failed, which keep their own repair in a shift of selected memories
  logic [NUM_MEMS-1:0] hold;

  modport sched(
      output rd_valid, rd_mem, wr_valid, wr_mem, wr_data, op_valid, op, abort, hold,
      input rd_ready, rd_data_valid, rd_data, wr_ready, op_ready, done, done_code, done_info, ready,
      error
  );
  modport repair(
      input rd_valid, rd_mem, wr_valid, wr_mem, wr_data, op_valid, op, abort, hold,
      output rd_ready, rd_data_valid, rd_data, wr_ready, op_ready, done, done_code, done_info, ready,
      error
  );
  modport monitor(
      input rd_valid, rd_mem, wr_valid, wr_mem, wr_data, op_valid, op, abort, hold, rd_ready,
      rd_data_valid, rd_data, wr_ready, op_ready, done, done_code, done_info, ready, error
  );
endinterface
// verilator lint_on DECLFILENAME
