// Return bus merge case

module tb_rbus_merge_case
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned INPUTS = COLLARS_PER_GROUP,
    parameter int unsigned ARITY  = 4,
    parameter int unsigned CYCLES = 20_000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  typedef struct packed {
    logic                valid;
    logic [COLLAR_W-1:0] source;
    rkind_e              kind;
    logic                fail;
    word_t               map;
    tag_t                tag;
  } result_t;

  // Count the merge stages down to one bus, at least one stage
  function automatic int unsigned expected_stages();
    int unsigned nodes = INPUTS;
    int unsigned stages = 0;
    while (nodes > 1) begin
      nodes = (nodes + ARITY - 1) / ARITY;
      stages++;
    end
    return (stages == 0) ? 1 : stages;
  endfunction

  localparam int unsigned STAGES = expected_stages();

  logic rst_n;
  result_t [INPUTS-1:0] drive;
  result_t seen;
  result_t history[$];
  longint unsigned results = 0;
  int unsigned checked = 0;

  nmb_rbus_if collar_bus[INPUTS] ();
  nmb_rbus_if merged ();

  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    assign collar_bus[i].valid  = drive[i].valid;
    assign collar_bus[i].source = drive[i].source;
    assign collar_bus[i].kind   = drive[i].kind;
    assign collar_bus[i].fail   = drive[i].fail;
    assign collar_bus[i].map    = drive[i].map;
    assign collar_bus[i].tag    = drive[i].tag;
  end

  nmb_rbus_merge #(
      .INPUTS(INPUTS),
      .ARITY (ARITY)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .collar_bus(collar_bus),
      .merged    (merged)
  );

  assign seen = {merged.valid, merged.source, merged.kind, merged.fail, merged.map, merged.tag};

  // Compare with the bus sent STAGES edges earlier, zero after a reset
  always @(posedge clk) begin
    result_t sent;
    if (history.size() == STAGES) begin
      checked++;
      if (seen !== history[0]) begin
        errors++;
        $error("merge %0d/%0d: cycle %0d: merged bus %h, expected %h", INPUTS, ARITY, checked, seen,
               history[0]);
      end
      void'(history.pop_front());
    end
    sent = '0;
    for (int unsigned i = 0; i < INPUTS; i++) sent = sent | drive[i];
    if (!rst_n) begin
      history.delete();
      repeat (STAGES) history.push_back('0);
    end else begin
      history.push_back(sent);
    end
  end

  function automatic result_t random_result(int unsigned source);
    result_t result;
    result.valid  = 1'b1;
    result.source = COLLAR_W'(source);
    result.kind   = rkind_e'($urandom_range(6));
    result.fail   = 1'($urandom);
    result.map = word_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    result.tag = tag_t'({$urandom, $urandom});
    return result;
  endfunction

  // Random single drivers, back to back and with gaps, and two resets under traffic
  initial begin
    errors = 0;
    done   = 1'b0;
    rst_n  = 1'b0;
    drive = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("merge %0d/%0d: %0d stages expected, %0d cycles", INPUTS, ARITY, STAGES, CYCLES);
    for (int unsigned c = 0; c < CYCLES; c++) begin
      drive = '0;
      if (c % 7919 == 7000) begin
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
        if ($urandom_range(3) != 0) begin
          int unsigned source;
          source = $urandom_range(INPUTS - 1);
          drive[source] = random_result(source);
          results++;
        end
      end
      @(negedge clk);
    end
    drive = '0;
    repeat (STAGES + 2) @(negedge clk);
    $display("merge %0d/%0d: %0d results sent, %0d cycles checked, %0d errors", INPUTS, ARITY,
             results, checked, errors);
    done = 1'b1;
  end

endmodule
