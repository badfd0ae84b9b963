// Return bus merge

module nmb_rbus_merge
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned INPUTS = COLLARS_PER_GROUP,
    parameter int unsigned ARITY  = 4
) (
    input logic clk,
    input logic rst_n,

    nmb_rbus_if.group  collar_bus[INPUTS],
    nmb_rbus_if.collar merged
);

  typedef struct packed {
    logic                valid;
    logic [COLLAR_W-1:0] source;
    rkind_e              kind;
    logic                fail;
    word_t               map;
    tag_t                tag;
  } result_t;

  // Nodes left after a number of merge stages
  function automatic int unsigned nodes_at(int unsigned level);
    int unsigned count = INPUTS;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count + ARITY - 1) / ARITY;
    end
    return count;
  endfunction

  function automatic int unsigned stage_count();
    int unsigned stages = 1;
    for (int unsigned level = 1; level < INPUTS; level++) begin
      if (nodes_at(level) > 1) begin
        stages = level + 1;
      end
    end
    return stages;
  endfunction

  localparam int unsigned STAGES = stage_count();

  if (ARITY < 2) begin : g_arity_check
    $error("nmb_rbus_merge: ARITY must be 2 or more");
  end

  result_t [INPUTS-1:0] inputs;
  result_t node[STAGES+1][INPUTS];

  // Flatten the collar buses
  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    assign inputs[i].valid  = collar_bus[i].valid;
    assign inputs[i].source = collar_bus[i].source;
    assign inputs[i].kind   = collar_bus[i].kind;
    assign inputs[i].fail   = collar_bus[i].fail;
    assign inputs[i].map    = collar_bus[i].map;
    assign inputs[i].tag    = collar_bus[i].tag;
    assign node[0][i]       = inputs[i];
  end

  // OR groups of ARITY nodes into one register per group and stage
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    for (genvar n = 0; n < INPUTS; n++) begin : g_node
      if (n < nodes_at(s + 1)) begin : g_merge
        result_t [ARITY-1:0] legs;
        result_t combined;

        for (genvar a = 0; a < ARITY; a++) begin : g_leg
          if (n * ARITY + a < nodes_at(s)) begin : g_used
            assign legs[a] = node[s][n*ARITY+a];
          end else begin : g_empty
            assign legs[a] = '0;
          end
        end

        always_comb begin
          combined = '0;
          for (int a = 0; a < ARITY; a++) begin
            combined = combined | legs[a];
          end
        end

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            node[s+1][n] <= '0;
          end else begin
            node[s+1][n] <= combined;
          end
        end
      end else begin : g_unused
        assign node[s+1][n] = '0;
      end
    end
  end

  assign merged.valid  = node[STAGES][0].valid;
  assign merged.source = node[STAGES][0].source;
  assign merged.kind   = node[STAGES][0].kind;
  assign merged.fail   = node[STAGES][0].fail;
  assign merged.map    = node[STAGES][0].map;
  assign merged.tag    = node[STAGES][0].tag;

endmodule
