// SRAM test-port model

module nmb_sram_model
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_fault_pkg::*;
#(
    parameter int MEM       = 0,
    parameter int ID        = MEM,
    parameter int ROWS      = -1,
    parameter int COL_BITS  = -1,
    parameter int BANK_BITS = -1,
    parameter int WIDTH     = -1,
    parameter int LATENCY   = -1,
    parameter bit SCRAMBLE  = 0
) (
    input  logic                               clk,
    input  logic                               mem_ce,
    input  logic                               mem_we,
    input  logic [    ADDR_W-1:0]              mem_addr,
    input  logic [ MAX_WIDTH-1:0]              mem_wdata,
    output logic [ MAX_WIDTH-1:0]              mem_rdata,
    input  logic [SPARE_ROWS-1:0]              rep_row_en,
    input  logic [SPARE_ROWS-1:0][RADDR_W-1:0] rep_row_addr,
    input  logic [SPARE_COLS-1:0]              rep_col_en,
    input  logic [SPARE_COLS-1:0][  BIT_W-1:0] rep_col_bit
);

  // Geometry, from the build unless overridden
  localparam int GeomRows = (ROWS >= 0) ? ROWS : int'(GEOM[MEM].rows);
  localparam int GeomColBits = (COL_BITS >= 0) ? COL_BITS : int'(GEOM[MEM].col_bits);
  localparam int GeomBankBits = (BANK_BITS >= 0) ? BANK_BITS : int'(GEOM[MEM].bank_bits);
  localparam int GeomWidth = (WIDTH >= 0) ? WIDTH : int'(GEOM[MEM].width);
  localparam int GeomLatency = (LATENCY >= 0) ? LATENCY : int'(GEOM[MEM].latency);
  localparam int GeomRowBits = (GeomRows > 1) ? $clog2(GeomRows) : 0;

  sram_store store = new(
      "", mem_geom(GeomRows, GeomColBits, GeomBankBits, GeomWidth, GeomLatency), ID
  );

  word_t pipe[2];

  initial begin
    store.name = $sformatf("%m");
    if (GeomLatency < 1 || GeomLatency > 3)
      $fatal(1, "%m: read latency %0d outside 1 to 3", GeomLatency);
    if (GeomWidth < 1 || GeomWidth > MAX_WIDTH)
      $fatal(1, "%m: width %0d outside 1 to %0d", GeomWidth, MAX_WIDTH);
    if (GeomRows < 1 || GeomBankBits + GeomRowBits + GeomColBits > ADDR_W)
      $fatal(1, "%m: geometry does not fit the %0d address bits", ADDR_W);
  end

  // Sample the port at the rising edge. Read data is valid only in the cycle
  // before the edge where the collar samples it, and is X (random bits in a
  // two-state simulator) in every other cycle, so a misaligned capture fails.
  // With SCRAMBLE the port returns the stored word XOR the scramble of its
  // address, as for a memory whose read data passes through unknown logic.
  always @(posedge clk) begin
    word_t result;
`ifdef VERILATOR
    result = store.noise_word();
`else
    result = 'x;
`endif
    store.repair = {rep_row_en, rep_row_addr, rep_col_en, rep_col_bit};
    store.now++;

    // Access the array
    if (mem_ce === 1'b1) begin
      if ($isunknown(mem_we) || $isunknown(mem_addr)) begin
        store.flag("unknown write enable or address while enabled");
      end else if (mem_we) begin
        if ($isunknown(mem_wdata & store.mask)) store.flag("unknown write data");
        store.write(int'(mem_addr), mem_wdata);
      end else begin
        result = store.read(int'(mem_addr));
        if (SCRAMBLE) result = result ^ (read_scramble(int'(mem_addr)) & store.mask);
      end
    end else if (mem_ce !== 1'b0) begin
      store.unknown_enables++;
    end

    // Delay read data by the latency
    pipe[0]   <= result;
    pipe[1]   <= pipe[0];
    mem_rdata <= (GeomLatency == 1) ? result : pipe[GeomLatency-2];
  end

endmodule
