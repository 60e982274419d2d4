// ASAP7 fakeram tiling of a single-port RAM (synthesis with HCE_ASAP7_MACROS only).
//
// Function: builds a Depth x Width single-port RAM from one kind of ASAP7 fakeram macro,
// chosen at elaboration as the one with the least area, counting a fixed allowance per tile
// for the placement halo and pin access. Tiles in depth are selected by the upper address
// bits (chip enable); tiles in width share the address, the last one padded with zeros.
// fakeram drives rd_out on every enabled cycle, writes included, so a holding register keeps
// rdata_o from the last read.
// Latency: as hce_ram_1p (read data the cycle after the read, held until the next read).
// Handshakes: none. Instantiated only by hce_ram_1p.

`default_nettype none

`ifdef HCE_ASAP7_MACROS

module hce_ram_1p_tiles #(
    parameter int unsigned Depth = 256,  // words
    parameter int unsigned Width = 32,  // bits per word
    // Derived: address width.
    localparam int unsigned AddrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 1
) (
    input  wire logic             clk_i,    // clock
    // Access port
    input  wire logic             req_i,    // access this cycle
    input  wire logic             we_i,     // 1 = write wdata_i, 0 = read
    input  wire logic [AddrW-1:0] addr_i,   // word address
    input  wire logic [Width-1:0] wdata_i,  // write data
    output logic      [Width-1:0] rdata_o   // read data, one cycle after the read
);

  // ASAP7 single-port fakeram macros: words, bits and area (0.01 um^2, from the LEF SIZE).
  localparam int unsigned NumMacros = 15;
  localparam int unsigned MacroDepthTab[NumMacros] = '{
      64,
      64,
      64,
      64,
      128,
      256,
      256,
      256,
      2048,
      64,
      64,
      32,
      512,
      256,
      256
  };
  localparam int unsigned MacroWidthTab[NumMacros] = '{
      21,
      25,
      28,
      256,
      64,
      32,
      34,
      256,
      39,
      20,
      22,
      46,
      8,
      64,
      128
  };
  localparam int unsigned MacroAreaTab[NumMacros] = '{
      6171,
      7866,
      8778,
      155610,
      36115,
      35112,
      37506,
      279300,
      338698,
      5958,
      6597,
      6810,
      17556,
      70224,
      140448
  };
  // Allowance per tile for the halo and pin-access channel (0.01 um^2).
  localparam int unsigned TileOverhead = 40000;

  // Tiles of macro m needed for the array.
  function automatic int unsigned tiles_of(int unsigned m);
    int unsigned rows;
    int unsigned cols;
    rows = (Depth + MacroDepthTab[m] - 1) / MacroDepthTab[m];
    cols = (Width + MacroWidthTab[m] - 1) / MacroWidthTab[m];
    return rows * cols;
  endfunction

  // Macro with the least total area including the per-tile allowance.
  function automatic int unsigned pick_macro();
    int unsigned best;
    longint unsigned best_cost;
    longint unsigned cost;
    best = 0;
    best_cost = '1;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      cost = longint'(tiles_of(m)) * longint'(MacroAreaTab[m] + TileOverhead);
      if (cost < best_cost) begin
        best = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned MacroSel = pick_macro();
  localparam int unsigned MacroDepth = MacroDepthTab[MacroSel];
  localparam int unsigned MacroWidth = MacroWidthTab[MacroSel];
  localparam int unsigned MacroAddrW = unsigned'($clog2(MacroDepth));
  localparam int unsigned RowTiles = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned ColTiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = ColTiles * MacroWidth;
  localparam int unsigned RowW = (RowTiles > 1) ? unsigned'($clog2(RowTiles)) : 1;

  // Address split: macro word address and tile row.
  logic [MacroAddrW-1:0] tile_addr;
  logic [RowW-1:0] tile_row;

  if (AddrW > MacroAddrW) begin : gen_row_addr
    assign tile_addr = addr_i[MacroAddrW-1:0];
    assign tile_row  = RowW'(addr_i[AddrW-1:MacroAddrW]);
  end else begin : gen_one_row
    assign tile_addr = MacroAddrW'(addr_i);
    assign tile_row  = '0;
  end

  // Write data padded to whole tiles.
  logic [PadWidth-1:0] tile_wdata;
  assign tile_wdata = PadWidth'(wdata_i);

  // Read data of every tile row.
  logic [RowTiles-1:0][PadWidth-1:0] tile_rdata;

  for (genvar r = 0; r < RowTiles; r++) begin : gen_row
    logic row_ce;
    assign row_ce = req_i && (tile_row == RowW'(r));
    for (genvar c = 0; c < ColTiles; c++) begin : gen_col
      hce_ram_1p_macro #(
          .MacroSel(MacroSel),
          .Depth   (MacroDepth),
          .Width   (MacroWidth)
      ) u_macro (
          .clk_i  (clk_i),
          .ce_i   (row_ce),
          .we_i   (we_i),
          .addr_i (tile_addr),
          .wdata_i(tile_wdata[c*MacroWidth+:MacroWidth]),
          .rdata_o(tile_rdata[r][c*MacroWidth+:MacroWidth])
      );
    end
  end

  // Row and read flag of the access in the previous cycle.
  logic [ RowW-1:0] rd_row_q;
  logic             rd_done_q;
  // Data of the last read, kept while later cycles write or idle.
  logic [Width-1:0] rd_hold_q;
  logic [Width-1:0] rd_fresh;

  always_ff @(posedge clk_i) begin : read_track_regs
    rd_done_q <= req_i && !we_i;
    if (req_i && !we_i) begin
      rd_row_q <= tile_row;
    end
  end

  assign rd_fresh = tile_rdata[rd_row_q][Width-1:0];

  always_ff @(posedge clk_i) begin : read_hold_reg
    if (rd_done_q) begin
      rd_hold_q <= rd_fresh;
    end
  end

  assign rdata_o = rd_done_q ? rd_fresh : rd_hold_q;

endmodule

`endif

`default_nettype wire
