// Link node with flat ports, for equivalence proofs

module nmb_link_node_flat
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_link_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  lane_t                  ring_in,
    output lane_t                  ring_out,
    input  logic  [NUM_GROUPS-1:0] stop_in,
    output logic  [NUM_GROUPS-1:0] stop_out,
    input  logic  [NUM_GROUPS-1:0] idle_in,
    output logic  [NUM_GROUPS-1:0] idle_out,
    input  logic  [NUM_GROUPS-1:0] fault_in,
    output logic  [NUM_GROUPS-1:0] fault_out,
    output logic                   protocol_error,

    output logic      job_valid,
    output job_t      job,
    input  logic      job_ready,
    input  logic      res_valid,
    input  jres_t     res,
    output logic      res_ready,
    output logic      dreq_valid,
    output diag_req_t dreq,
    input  logic      dreq_ready,
    input  logic      drsp_valid,
    input  diag_rsp_t drsp,
    output logic      drsp_ready,
    output logic      ucode_valid,
    output ucode_wr_t ucode,
    output logic      infield_valid,
    output infield_t  infield,
    input  logic      evt_valid,
    input  event_t    evt,
    output logic      evt_ready,
    output logic      sig_valid,
    output sig_wr_t   sig,
    input  logic      sig_ready,
    output logic      sreq_valid,
    output sig_req_t  sreq,
    input  logic      sreq_ready,
    input  logic      srsp_valid,
    input  sig_rsp_t  srsp,
    output logic      srsp_ready,
    output logic      stop,
    input  logic      idle
);

  nmb_job_if job_bus ();

  assign job_valid          = job_bus.job_valid;
  assign job                = job_bus.job;
  assign job_bus.job_ready  = job_ready;
  assign job_bus.res_valid  = res_valid;
  assign job_bus.res        = res;
  assign res_ready          = job_bus.res_ready;
  assign dreq_valid         = job_bus.dreq_valid;
  assign dreq               = job_bus.dreq;
  assign job_bus.dreq_ready = dreq_ready;
  assign job_bus.drsp_valid = drsp_valid;
  assign job_bus.drsp       = drsp;
  assign drsp_ready         = job_bus.drsp_ready;
  assign ucode_valid        = job_bus.ucode_valid;
  assign ucode              = job_bus.ucode;
  assign infield_valid      = job_bus.infield_valid;
  assign infield            = job_bus.infield;
  assign job_bus.evt_valid  = evt_valid;
  assign job_bus.evt        = evt;
  assign evt_ready          = job_bus.evt_ready;
  assign sig_valid          = job_bus.sig_valid;
  assign sig                = job_bus.sig;
  assign job_bus.sig_ready  = sig_ready;
  assign sreq_valid         = job_bus.sreq_valid;
  assign sreq               = job_bus.sreq;
  assign job_bus.sreq_ready = sreq_ready;
  assign job_bus.srsp_valid = srsp_valid;
  assign job_bus.srsp       = srsp;
  assign srsp_ready         = job_bus.srsp_ready;
  assign stop               = job_bus.stop;
  assign job_bus.idle       = idle;

  nmb_link_node #(
      .GROUP(0)
  ) u_node (
      .clk           (clk),
      .rst_n         (rst_n),
      .ring_in       (ring_in),
      .ring_out      (ring_out),
      .stop_in       (stop_in),
      .stop_out      (stop_out),
      .idle_in       (idle_in),
      .idle_out      (idle_out),
      .fault_in      (fault_in),
      .fault_out     (fault_out),
      .job           (job_bus.node),
      .protocol_error(protocol_error)
  );

endmodule
