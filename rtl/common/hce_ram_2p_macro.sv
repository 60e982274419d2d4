// One ASAP7 1R1W fakeregfile macro (synthesis with HCE_ASAP7_MACROS only).
//
// Function: instantiates the fakeregfile macro MacroSel of the table in hce_ram_2p_tiles,
// whose size must be Depth x Width, with both macro clocks on clk_i and the write mask all
// ones; enables are active high. Latency: rd_data_o one cycle after rd_en_i.
// Handshakes: none. A read and a write of one address on one edge give an unspecified read.

`default_nettype none

`ifdef HCE_ASAP7_MACROS

module hce_ram_2p_macro #(
    parameter int unsigned MacroSel = 0,  // index in the hce_ram_2p_tiles macro table
    parameter int unsigned Depth = 32,  // macro words
    parameter int unsigned Width = 46,  // macro bits per word
    // Derived: address width.
    localparam int unsigned AddrW = unsigned'($clog2(Depth))
) (
    input  wire logic             clk_i,      // clock of both ports
    input  wire logic             wr_en_i,    // write this cycle
    input  wire logic [AddrW-1:0] wr_addr_i,  // write word address
    input  wire logic [Width-1:0] wr_data_i,  // write data
    input  wire logic             rd_en_i,    // read this cycle
    input  wire logic [AddrW-1:0] rd_addr_i,  // read word address
    output logic      [Width-1:0] rd_data_o   // read data
);

  // Every bit of a word is written: the wrapper has no byte or bit mask.
  localparam logic [Width-1:0] FullMask = '1;

  case (MacroSel)
    0: begin : gen_32x46
      fakeregfile_32x46 u_ram (
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (FullMask),
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    1: begin : gen_64x64
      fakeregfile_64x64 u_ram (
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (FullMask),
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    2: begin : gen_128x64
      fakeregfile_128x64 u_ram (
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (FullMask),
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    default:
    begin : gen_bad_macro
      $error("hce_ram_2p_macro: MacroSel out of range");
    end
  endcase

endmodule

`endif

`default_nettype wire
