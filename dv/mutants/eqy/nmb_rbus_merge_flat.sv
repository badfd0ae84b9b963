// Return bus merge with flat ports

module nmb_rbus_merge_flat
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   [COLLARS_PER_GROUP-1:0]               in_valid,
    input logic   [COLLARS_PER_GROUP-1:0][COLLAR_W-1:0] in_source,
    input rkind_e [COLLARS_PER_GROUP-1:0]               in_kind,
    input logic   [COLLARS_PER_GROUP-1:0]               in_fail,
    input word_t  [COLLARS_PER_GROUP-1:0]               in_map,
    input tag_t   [COLLARS_PER_GROUP-1:0]               in_tag,

    output logic                out_valid,
    output logic [COLLAR_W-1:0] out_source,
    output rkind_e              out_kind,
    output logic                out_fail,
    output word_t               out_map,
    output tag_t                out_tag
);

  nmb_rbus_if collar_bus[COLLARS_PER_GROUP] ();
  nmb_rbus_if merged ();

  for (genvar i = 0; i < COLLARS_PER_GROUP; i++) begin : g_input
    assign collar_bus[i].valid  = in_valid[i];
    assign collar_bus[i].source = in_source[i];
    assign collar_bus[i].kind   = in_kind[i];
    assign collar_bus[i].fail   = in_fail[i];
    assign collar_bus[i].map    = in_map[i];
    assign collar_bus[i].tag    = in_tag[i];
  end

  nmb_rbus_merge u_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .collar_bus(collar_bus),
      .merged    (merged)
  );

  assign out_valid  = merged.valid;
  assign out_source = merged.source;
  assign out_kind   = merged.kind;
  assign out_fail   = merged.fail;
  assign out_map    = merged.map;
  assign out_tag    = merged.tag;

endmodule
