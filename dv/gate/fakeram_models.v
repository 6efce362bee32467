`timescale 1ns / 1ps

// Behavioural stand-ins for the platform's fakeram macros, matching the model
// in cw_ram_sp: contents start at x and the read data holds while ce_in is low.
module cw_gate_fakeram #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram7_2048x39 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [10:0] addr_in;
  input wire [38:0] wd_in;
  output wire [38:0] rd_out;

  cw_gate_fakeram #(
      .DEPTH (2048),
      .WIDTH (39),
      .ADDR_W(11)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x32 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [7:0] addr_in;
  input wire [31:0] wd_in;
  output wire [31:0] rd_out;

  cw_gate_fakeram #(
      .DEPTH (256),
      .WIDTH (32),
      .ADDR_W(8)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x34 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [7:0] addr_in;
  input wire [33:0] wd_in;
  output wire [33:0] rd_out;

  cw_gate_fakeram #(
      .DEPTH (256),
      .WIDTH (34),
      .ADDR_W(8)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_128x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [6:0] addr_in;
  input wire [63:0] wd_in;
  output wire [63:0] rd_out;

  cw_gate_fakeram #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x21 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [20:0] wd_in;
  output wire [20:0] rd_out;

  cw_gate_fakeram #(
      .DEPTH (64),
      .WIDTH (21),
      .ADDR_W(6)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x25 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [24:0] wd_in;
  output wire [24:0] rd_out;

  cw_gate_fakeram #(
      .DEPTH (64),
      .WIDTH (25),
      .ADDR_W(6)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x28 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [27:0] wd_in;
  output wire [27:0] rd_out;

  cw_gate_fakeram #(
      .DEPTH (64),
      .WIDTH (28),
      .ADDR_W(6)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule
