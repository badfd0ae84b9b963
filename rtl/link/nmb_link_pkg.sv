// Link slot format

package nmb_link_pkg;

  import nmb_cfg::*;
  import nmb_pkg::*;

  // Lane
  localparam int unsigned LANE_W = 8;

  typedef struct packed {
    logic              start;
    logic [LANE_W-1:0] data;
  } lane_t;

  // Frame types
  typedef enum logic [1:0] {
    FT_CMD  = 2'd0,
    FT_CACK = 2'd1,
    FT_RES  = 2'd2,
    FT_RACK = 2'd3
  } frame_e;

  typedef struct packed {
    logic               occupied;
    frame_e             frame;
    logic [KIND_W-1:0]  kind;
    logic [GROUP_W-1:0] group;
    logic               seq;
    logic               epoch;
    logic               last;
  } header_t;

  // Slot geometry
  localparam int unsigned HEADER_W = $bits(header_t);
  localparam int unsigned HEADER_BEATS = (HEADER_W + LANE_W - 1) / LANE_W;
  localparam int unsigned JRES_W = $bits(jres_t);
  localparam int unsigned PAYLOAD_BEATS = (max2(DN_W, JRES_W) + LANE_W - 1) / LANE_W;
  localparam int unsigned PAYLOAD_W = PAYLOAD_BEATS * LANE_W;
  localparam int unsigned BODY_BEATS = HEADER_BEATS + PAYLOAD_BEATS;
  localparam int unsigned BODY_W = BODY_BEATS * LANE_W;
  localparam int unsigned CHECK_W = 16;
  localparam int unsigned CHECK_BEATS = CHECK_W / LANE_W;
  localparam int unsigned SLOT_BEATS = BODY_BEATS + CHECK_BEATS;
  localparam int unsigned BEAT_W = $clog2(SLOT_BEATS + 1);

  // Messages longer than one payload travel as fragments
  localparam int unsigned FRAGMENTS = (UP_W + PAYLOAD_W - 1) / PAYLOAD_W;
  localparam int unsigned FRAG_W = (FRAGMENTS > 1) ? $clog2(FRAGMENTS) : 1;
  localparam int unsigned MSG_W = FRAGMENTS * PAYLOAD_W;

  // Ring timing in cycles
  localparam int unsigned NODE_DELAY = HEADER_BEATS + 1;
  localparam int unsigned RING_MARGIN = SLOT_BEATS;
  localparam int unsigned LAP = NUM_GROUPS * NODE_DELAY + SLOT_BEATS + 4 + RING_MARGIN;
  localparam int unsigned QUIET = LAP + NUM_GROUPS + 4;
  localparam int unsigned TIMEOUT = 2 * LAP + 4 * NUM_GROUPS * SLOT_BEATS;
  localparam int unsigned RETRY_LIMIT = 8;

  // Slot check beats: a CRC-16 with x^16 + x^12 + x^5 + 1 over the header and
  // payload beats, one beat per step from zero, sent high byte first
  localparam logic [CHECK_W-1:0] CHECK_POLY = 16'h1021;

  function automatic logic [CHECK_W-1:0] check_step(logic [CHECK_W-1:0] check,
                                                    logic [LANE_W-1:0] beat);
    logic [CHECK_W-1:0] value;
    value = check ^ (CHECK_W'(beat) << (CHECK_W - LANE_W));
    for (int step = 0; step < LANE_W; step++) begin
      value = value[CHECK_W-1] ? ((value << 1) ^ CHECK_POLY) : (value << 1);
    end
    return value;
  endfunction

  // Build the body of a slot, header in the first beats
  function automatic logic [BODY_W-1:0] slot_body(header_t header, logic [PAYLOAD_W-1:0] payload);
    logic [BODY_W-1:0] body;
    body = '0;
    body[BODY_W-1-:HEADER_W] = header;
    body[PAYLOAD_W-1:0] = payload;
    return body;
  endfunction

endpackage
