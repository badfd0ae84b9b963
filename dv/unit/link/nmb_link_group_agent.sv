// Group model for the link testbench

module nmb_link_group_agent
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_link_tb_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic            clk,
    input logic            rst_n,
          nmb_job_if.group job
);

  int unsigned ready_percent = 70;
  int unsigned run_max = 60;
  int unsigned event_rate = 0;

  logic        stopped;
  logic        running;
  int unsigned run_left;
  job_t        current;
  logic        diag_busy;
  int unsigned diag_left;
  diag_req_t   request;
  logic        job_ready;
  logic        dreq_ready;
  logic        res_valid;
  jres_t       res;
  logic        drsp_valid;
  diag_rsp_t   drsp;
  logic        evt_valid;
  event_t      evt;
  int unsigned event_serial;
  logic        sig_ready;
  logic        fetch_busy;
  int unsigned fetch_left;
  sig_req_t    fetch;
  logic        sreq_ready;
  logic        srsp_valid;
  sig_rsp_t    srsp;

  initial begin
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("run_max=%d", run_max));
    void'($value$plusargs("events=%d", event_rate));
  end

  assign job.job_ready = job_ready;
  assign job.dreq_ready = dreq_ready;
  assign job.res_valid = res_valid;
  assign job.res = res;
  assign job.drsp_valid = drsp_valid;
  assign job.drsp = drsp;
  assign job.evt_valid = evt_valid;
  assign job.evt = evt;
  assign job.sig_ready = sig_ready;
  assign job.sreq_ready = sreq_ready;
  assign job.srsp_valid = srsp_valid;
  assign job.srsp = srsp;

  // Show idle while nothing runs and no answer waits
  assign job.idle = !running && !res_valid && !diag_busy && !drsp_valid && !fetch_busy &&
      !srsp_valid;

  function automatic logic [255:0] random_bits();
    logic [255:0] bits;
    for (int word = 0; word < 8; word++) bits[word*32+:32] = $urandom;
    return bits;
  endfunction

  function automatic jres_t make_result(job_t source);
    logic [255:0] bits;
    jres_t result;
    bits          = random_bits();
    result        = bits[$bits(jres_t)-1:0];
    result.collar = source.collar;
    result.code   = JR_PASS;
    result.fails  = source.pause[JOB_FAILS_W-1:0];
    return result;
  endfunction

  function automatic diag_rsp_t make_response(diag_req_t source);
    logic [255:0] bits;
    diag_rsp_t response;
    bits                  = random_bits();
    response              = bits[$bits(diag_rsp_t)-1:0];
    response.found        = 1'b1;
    response.index        = source.from;
    response.entry.collar = source.collar;
    return response;
  endfunction

  function automatic sig_rsp_t make_signature(sig_req_t source);
    logic [255:0] bits;
    sig_rsp_t response;
    bits           = random_bits();
    response       = bits[$bits(sig_rsp_t)-1:0];
    response.chunk = source.chunk;
    return response;
  endfunction

  // Events carry a serial number in their low bits, so that each is unique
  function automatic event_t make_event();
    logic [255:0] bits;
    event_t event_word;
    bits = random_bits();
    event_word = bits[$bits(event_t)-1:0];
    event_word[15:0] = 16'(event_serial);
    event_serial++;
    return event_word;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid  <= 1'b0;
      stopped    <= 1'b0;
      running    <= 1'b0;
      diag_busy  <= 1'b0;
      job_ready  <= 1'b0;
      dreq_ready <= 1'b0;
      res_valid  <= 1'b0;
      drsp_valid <= 1'b0;
      sig_ready  <= 1'b0;
      fetch_busy <= 1'b0;
      sreq_ready <= 1'b0;
      srsp_valid <= 1'b0;
    end else begin
      stopped <= job.stop;
      if (job.stop && !stopped) sb_group_stop(GROUP);

      // Take commands
      if (job.job_valid && job.job_ready) begin
        sb_execute(GROUP, int'(DN_JOB), data_t'(job.job));
        current  <= job.job;
        running  <= 1'b1;
        run_left <= 1 + $urandom_range(run_max);
      end
      if (job.dreq_valid && job.dreq_ready) begin
        sb_execute(GROUP, int'(DN_DIAG_REQ), data_t'(job.dreq));
        request   <= job.dreq;
        diag_busy <= 1'b1;
        diag_left <= 1 + $urandom_range(8);
      end
      if (job.ucode_valid) sb_execute(GROUP, int'(DN_UCODE), data_t'(job.ucode));
      if (job.sig_valid && job.sig_ready) sb_execute(GROUP, int'(DN_SIGNATURE), data_t'(job.sig));
      if (job.sreq_valid && job.sreq_ready) begin
        sb_execute(GROUP, int'(DN_SIG_FETCH), data_t'(job.sreq));
        fetch      <= job.sreq;
        fetch_busy <= 1'b1;
        fetch_left <= 1 + $urandom_range(8);
      end
      if (job.infield_valid) sb_execute(GROUP, int'(DN_INFIELD), data_t'(job.infield));
      job_ready <= !running && !(job.job_valid && job.job_ready) && ($urandom_range(
          99
      ) < ready_percent);
      dreq_ready <= !diag_busy && !(job.dreq_valid && job.dreq_ready) && ($urandom_range(
          99
      ) < ready_percent);
      sig_ready <= !(job.sig_valid && job.sig_ready) && ($urandom_range(99) < ready_percent);
      sreq_ready <= !fetch_busy && !(job.sreq_valid && job.sreq_ready) && ($urandom_range(
          99
      ) < ready_percent);

      // Hand messages over
      if (res_valid && job.res_ready) res_valid <= 1'b0;
      if (drsp_valid && job.drsp_ready) drsp_valid <= 1'b0;
      if (srsp_valid && job.srsp_ready) srsp_valid <= 1'b0;

      // Offer in-field events now and then
      if ((!evt_valid || job.evt_ready) && !job.stop && events_on && $urandom_range(
              999
          ) < event_rate) begin
        event_t event_word;
        event_word = make_event();
        sb_event(GROUP, data_t'(event_word));
        evt       <= event_word;
        evt_valid <= 1'b1;
      end else if (evt_valid && job.evt_ready) begin
        evt_valid <= 1'b0;
      end

      // Finish jobs and look-ups
      if (running && !res_valid && !job.stop) begin
        if (run_left > 1) begin
          run_left <= run_left - 1;
        end else begin
          jres_t result;
          result = make_result(current);
          sb_produce(GROUP, int'(UP_RESULT), data_t'(result));
          res       <= result;
          res_valid <= 1'b1;
          running   <= 1'b0;
        end
      end
      if (diag_busy && !drsp_valid && !job.stop) begin
        if (diag_left > 1) begin
          diag_left <= diag_left - 1;
        end else begin
          diag_rsp_t response;
          response = make_response(request);
          sb_produce(GROUP, int'(UP_DIAG), data_t'(response));
          drsp       <= response;
          drsp_valid <= 1'b1;
          diag_busy  <= 1'b0;
        end
      end

      if (fetch_busy && !srsp_valid && !job.stop) begin
        if (fetch_left > 1) begin
          fetch_left <= fetch_left - 1;
        end else begin
          sig_rsp_t response;
          response = make_signature(fetch);
          sb_produce(GROUP, int'(UP_SIGNATURE), data_t'(response));
          srsp       <= response;
          srsp_valid <= 1'b1;
          fetch_busy <= 1'b0;
        end
      end

      // A stop cancels the job and any message not yet taken
      if (job.stop) begin
        running    <= 1'b0;
        diag_busy  <= 1'b0;
        fetch_busy <= 1'b0;
        res_valid  <= 1'b0;
        drsp_valid <= 1'b0;
        srsp_valid <= 1'b0;
        evt_valid  <= 1'b0;
      end
    end
  end

endmodule
