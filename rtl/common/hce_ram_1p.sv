// Single-port synchronous RAM wrapper: the only place a one-port RAM is written.
//
// Function: one read or one write per cycle on addr_i, selected by we_i while req_i is high.
// Simulation and small arrays use a behavioural array; with HCE_ASAP7_MACROS an array over
// MacroMinBits bits is built from ASAP7 fakeram macros, tiled in depth and in width.
// Latency: rdata_o is valid the cycle after req_i && !we_i and is held until the next read
// (a write does not change it). Contents are undefined until written; no reset.
// Handshakes: none; an address at or above Depth is not allowed.

`default_nettype none

module hce_ram_1p #(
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

  // Arrays above this size go to macros when synthesized for ASAP7 (the flow's limit).
  localparam int unsigned MacroMinBits = 4096;

  if (Depth < 2) begin : gen_depth_check
    $error("hce_ram_1p: Depth must be at least 2");
  end
  if (Width < 1) begin : gen_width_check
    $error("hce_ram_1p: Width must be at least 1");
  end

  // Set only by the synthesis flow, which has the macros' LEF and Liberty.
`ifdef HCE_ASAP7_MACROS
  localparam bit MacroFlow = 1'b1;
`else
  localparam bit MacroFlow = 1'b0;
`endif
  localparam bit UseMacros = MacroFlow && ((Depth * Width) > MacroMinBits);

  if (!UseMacros) begin : gen_behavioural

    // Storage array; no reset, nothing relies on its initial contents.
    logic [Width-1:0] ram_mem_q[Depth];
    // Read data register, loaded by reads only.
    logic [Width-1:0] ram_rdata_q;

    always_ff @(posedge clk_i) begin : ram_write
      if (req_i && we_i) begin
        ram_mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin : ram_read
      if (req_i && !we_i) begin
        ram_rdata_q <= ram_mem_q[addr_i];
      end
    end

    assign rdata_o = ram_rdata_q;

  end else begin : gen_macros

    hce_ram_1p_tiles #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiles (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );

  end

endmodule

`default_nettype wire
