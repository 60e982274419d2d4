// ASAP7 fakeregfile tiling of a two-port RAM (synthesis with HCE_ASAP7_MACROS only).
//
// Function: builds a Depth x Width 1R1W RAM from one kind of ASAP7 fakeregfile macro, chosen
// at elaboration as the one with the least area counting a fixed allowance per tile. Both
// macro clocks are clk_i. The macro's result for a read of the word written on the same edge
// is not specified, so writes are delayed one cycle in a write buffer: the array then never
// sees a read and a write of one address on one edge that matters, because a read of the
// buffered word takes the buffer's data instead (that word is the newest data at the time of
// the read, and a write issued in the read's own cycle is still ahead of the array: old data).
// Latency: as hce_ram_2p (read data the cycle after rd_en_i, held until the next read).
// Handshakes: none. Instantiated only by hce_ram_2p.

`default_nettype none

`ifdef HCE_ASAP7_MACROS

module hce_ram_2p_tiles #(
    parameter int unsigned Depth = 256,  // words
    parameter int unsigned Width = 32,  // bits per word
    // Derived: address width.
    localparam int unsigned AddrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 1
) (
    input  wire logic             clk_i,      // clock of both ports
    // Write port
    input  wire logic             wr_en_i,    // write this cycle
    input  wire logic [AddrW-1:0] wr_addr_i,  // write word address
    input  wire logic [Width-1:0] wr_data_i,  // write data
    // Read port
    input  wire logic             rd_en_i,    // read this cycle
    input  wire logic [AddrW-1:0] rd_addr_i,  // read word address
    output logic      [Width-1:0] rd_data_o   // read data, one cycle after rd_en_i
);

  // ASAP7 1R1W fakeregfile macros: words, bits and area (0.01 um^2, from the LEF SIZE).
  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroDepthTab[NumMacros] = '{32, 64, 128};
  localparam int unsigned MacroWidthTab[NumMacros] = '{46, 64, 64};
  localparam int unsigned MacroAreaTab[NumMacros] = '{10214, 23408, 28090};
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

  // Write buffer: the write of the previous cycle, committed to the array this cycle. The
  // flag is not reset (the port has none): a spurious commit before the first write only
  // changes contents that are undefined anyway.
  logic             wbuf_valid_q;
  logic [AddrW-1:0] wbuf_addr_q;
  logic [Width-1:0] wbuf_data_q;

  always_ff @(posedge clk_i) begin : wbuf_valid_reg
    wbuf_valid_q <= wr_en_i;
  end

  always_ff @(posedge clk_i) begin : wbuf_data_regs
    if (wr_en_i) begin
      wbuf_addr_q <= wr_addr_i;
      wbuf_data_q <= wr_data_i;
    end
  end

  // Address split of both ports: macro word address and tile row.
  logic [MacroAddrW-1:0] wr_tile_addr;
  logic [MacroAddrW-1:0] rd_tile_addr;
  logic [      RowW-1:0] wr_tile_row;
  logic [      RowW-1:0] rd_tile_row;

  if (AddrW > MacroAddrW) begin : gen_row_addr
    assign wr_tile_addr = wbuf_addr_q[MacroAddrW-1:0];
    assign wr_tile_row  = RowW'(wbuf_addr_q[AddrW-1:MacroAddrW]);
    assign rd_tile_addr = rd_addr_i[MacroAddrW-1:0];
    assign rd_tile_row  = RowW'(rd_addr_i[AddrW-1:MacroAddrW]);
  end else begin : gen_one_row
    assign wr_tile_addr = MacroAddrW'(wbuf_addr_q);
    assign wr_tile_row  = '0;
    assign rd_tile_addr = MacroAddrW'(rd_addr_i);
    assign rd_tile_row  = '0;
  end

  // Write data padded to whole tiles.
  logic [PadWidth-1:0] tile_wdata;
  assign tile_wdata = PadWidth'(wbuf_data_q);

  // Read data of every tile row.
  logic [RowTiles-1:0][PadWidth-1:0] tile_rdata;

  for (genvar r = 0; r < RowTiles; r++) begin : gen_row
    logic row_wen;
    logic row_ren;
    assign row_wen = wbuf_valid_q && (wr_tile_row == RowW'(r));
    assign row_ren = rd_en_i && (rd_tile_row == RowW'(r));
    for (genvar c = 0; c < ColTiles; c++) begin : gen_col
      hce_ram_2p_macro #(
          .MacroSel(MacroSel),
          .Depth   (MacroDepth),
          .Width   (MacroWidth)
      ) u_macro (
          .clk_i    (clk_i),
          .wr_en_i  (row_wen),
          .wr_addr_i(wr_tile_addr),
          .wr_data_i(tile_wdata[c*MacroWidth+:MacroWidth]),
          .rd_en_i  (row_ren),
          .rd_addr_i(rd_tile_addr),
          .rd_data_o(tile_rdata[r][c*MacroWidth+:MacroWidth])
      );
    end
  end

  // Read of the word being committed this cycle: take it from the write buffer.
  logic rd_bypass;
  assign rd_bypass = wbuf_valid_q && (wbuf_addr_q == rd_addr_i);

  // Row, bypass and read flag of the previous cycle's read, and the bypassed data.
  logic [ RowW-1:0] rd_row_q;
  logic             rd_done_q;
  logic             rd_bypass_q;
  logic [Width-1:0] rd_bypass_data_q;
  // Data of the last read, kept while later cycles idle.
  logic [Width-1:0] rd_hold_q;
  logic [Width-1:0] rd_fresh;

  always_ff @(posedge clk_i) begin : read_flag_reg
    rd_done_q <= rd_en_i;
  end

  always_ff @(posedge clk_i) begin : read_track_regs
    if (rd_en_i) begin
      rd_row_q         <= rd_tile_row;
      rd_bypass_q      <= rd_bypass;
      rd_bypass_data_q <= wbuf_data_q;
    end
  end

  assign rd_fresh = rd_bypass_q ? rd_bypass_data_q : tile_rdata[rd_row_q][Width-1:0];

  always_ff @(posedge clk_i) begin : read_hold_reg
    if (rd_done_q) begin
      rd_hold_q <= rd_fresh;
    end
  end

  assign rd_data_o = rd_done_q ? rd_fresh : rd_hold_q;

endmodule

`endif

`default_nettype wire
