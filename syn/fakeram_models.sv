// Behavioural views of the platform's RAM macros, for macro and netlist simulation.
// The read port holds its word until the next read, also across writes.

/* verilator lint_off DECLFILENAME */  // one file for the macro set, as a cell library

// SINGLE-PORT MODEL
module ndp_fakeram_model #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 256,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
endmodule

// ONE-READ-ONE-WRITE MODEL
module ndp_fakeregfile_model #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read beside a write of the same word returns the old word.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
endmodule

// MACROS

module fakeram7_256x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  ndp_fakeram_model #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .*
  );
endmodule

module fakeram7_2048x39 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [10:0] addr_in,
    input logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  ndp_fakeram_model #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_model (
      .*
  );
endmodule

module fakeram7_128x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [6:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  ndp_fakeram_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x32 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  ndp_fakeram_model #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .*
  );
endmodule

module fakeram_32x46 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [4:0] addr_in,
    input logic [45:0] wd_in,
    output logic [45:0] rd_out
);
  ndp_fakeram_model #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .*
  );
endmodule

module fakeram_512x8 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [8:0] addr_in,
    input logic [7:0] wd_in,
    output logic [7:0] rd_out
);
  ndp_fakeram_model #(
      .DEPTH(512),
      .WIDTH(8)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_128x64 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);
  ndp_fakeregfile_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_64x64 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic [5:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wen_in,
    input logic [5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);
  ndp_fakeregfile_model #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_32x46 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic [4:0] raddr_in,
    output logic [45:0] rdata_out,
    input logic wen_in,
    input logic [4:0] waddr_in,
    input logic [45:0] wdata_in,
    input logic [45:0] wmask_in
);
  ndp_fakeregfile_model #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .*
  );
endmodule
