// One ASAP7 single-port fakeram macro (synthesis with HCE_ASAP7_MACROS only).
//
// Function: instantiates the fakeram macro MacroSel of the table in hce_ram_1p_tiles, whose
// size must be Depth x Width; the macro pins are active high (ce_in, we_in), no write mask.
// Latency: rdata_o one cycle after an enabled cycle (read or write: the macro reads the
// addressed word on every enabled cycle). Handshakes: none.

`default_nettype none

`ifdef HCE_ASAP7_MACROS

module hce_ram_1p_macro #(
    parameter int unsigned MacroSel = 0,  // index in the hce_ram_1p_tiles macro table
    parameter int unsigned Depth = 64,  // macro words
    parameter int unsigned Width = 21,  // macro bits per word
    // Derived: address width.
    localparam int unsigned AddrW = unsigned'($clog2(Depth))
) (
    input  wire logic             clk_i,    // clock
    input  wire logic             ce_i,     // access this cycle
    input  wire logic             we_i,     // 1 = write, 0 = read
    input  wire logic [AddrW-1:0] addr_i,   // word address
    input  wire logic [Width-1:0] wdata_i,  // write data
    output logic      [Width-1:0] rdata_o   // read data
);

  case (MacroSel)
    0: begin : gen_64x21
      fakeram7_64x21 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    1: begin : gen_64x25
      fakeram7_64x25 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    2: begin : gen_64x28
      fakeram7_64x28 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    3: begin : gen_64x256
      fakeram7_64x256 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    4: begin : gen_128x64
      fakeram7_128x64 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    5: begin : gen_256x32
      fakeram7_256x32 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    6: begin : gen_256x34
      fakeram7_256x34 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    7: begin : gen_256x256
      fakeram7_256x256 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    8: begin : gen_2048x39
      fakeram7_2048x39 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    9: begin : gen_64x20
      fakeram_64x20 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    10: begin : gen_64x22
      fakeram_64x22 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    11: begin : gen_32x46
      fakeram_32x46 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    12: begin : gen_512x8
      fakeram_512x8 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    13: begin : gen_256x64
      fakeram_256x64 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    14: begin : gen_256x128
      fakeram_256x128 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : gen_bad_macro
      $error("hce_ram_1p_macro: MacroSel out of range");
    end
  endcase

endmodule

`endif

`default_nettype wire
