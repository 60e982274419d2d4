// Two-port synchronous RAM wrapper (one write port, one read port, one clock).
//
// Function: a write of wr_data_i at wr_addr_i and a read of rd_addr_i in the same cycle.
// A read of the address written in the same cycle returns the old data. Simulation and small
// arrays use a behavioural array; with HCE_ASAP7_MACROS an array over MacroMinBits bits, or
// any array with ForceMacro set, is built from ASAP7 fakeregfile (1R1W) macros, tiled in depth
// and in width.
// Latency: rd_data_o is valid the cycle after rd_en_i and is held until the next read.
// Contents are undefined until written; no reset.
// Handshakes: none; an address at or above Depth is not allowed.

`default_nettype none

module hce_ram_2p #(
    parameter int unsigned Depth = 256,  // words
    parameter int unsigned Width = 32,  // bits per word
    // 1: macros under the flow's limit too (an array whose macro tiles are smaller than flops)
    parameter bit ForceMacro = 1'b0,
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

  // Arrays above this size go to macros when synthesized for ASAP7 (the flow's limit).
  localparam int unsigned MacroMinBits = 4096;

  if (Depth < 2) begin : gen_depth_check
    $error("hce_ram_2p: Depth must be at least 2");
  end
  if (Width < 1) begin : gen_width_check
    $error("hce_ram_2p: Width must be at least 1");
  end

  // Set only by the synthesis flow, which has the macros' LEF and Liberty.
`ifdef HCE_ASAP7_MACROS
  localparam bit MacroFlow = 1'b1;
`else
  localparam bit MacroFlow = 1'b0;
`endif
  localparam bit UseMacros = MacroFlow && (ForceMacro || ((Depth * Width) > MacroMinBits));

  if (!UseMacros) begin : gen_behavioural

    // Storage array; no reset, nothing relies on its initial contents.
    logic [Width-1:0] ram_mem_q[Depth];
    // Read data register, loaded by reads only. Reading with a nonblocking update of the
    // array on the same edge gives the old data on a same-address collision.
    logic [Width-1:0] ram_rdata_q;

    always_ff @(posedge clk_i) begin : ram_write
      if (wr_en_i) begin
        ram_mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin : ram_read
      if (rd_en_i) begin
        ram_rdata_q <= ram_mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = ram_rdata_q;

  end else begin : gen_macros

    hce_ram_2p_tiles #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiles (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );

  end

endmodule

`default_nettype wire
