module cw_ram_sp #(
    parameter DEPTH = 2048,
    parameter WIDTH = 72
) (
    clk,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata
);

  function integer clog2;
    input integer value;
    integer remainder;
    begin
      clog2 = 0;
      for (remainder = value - 1; remainder > 0; remainder = remainder >> 1) begin
        clog2 = clog2 + 1;
      end
    end
  endfunction

  function integer columns;
    input integer width;
    input integer macro_width;
    begin
      columns = (width + macro_width - 1) / macro_width;
    end
  endfunction

  localparam ADDR_W = clog2(DEPTH);

  // macro shape per depth, the narrowest one that needs no more columns
  localparam COLS_256X32 = columns(WIDTH, 32);
  localparam COLS_256X34 = columns(WIDTH, 34);
  localparam COLS_64X21 = columns(WIDTH, 21);
  localparam COLS_64X25 = columns(WIDTH, 25);
  localparam COLS_64X28 = columns(WIDTH, 28);
  localparam MACRO_W_256 = (COLS_256X32 == COLS_256X34) ? 32 : 34;
  localparam MACRO_W_64 = (COLS_64X21 == COLS_64X28) ? 21 : (COLS_64X25 == COLS_64X28) ? 25 : 28;
  localparam MACRO_W = (DEPTH == 2048) ? 39 : (DEPTH == 256) ? MACRO_W_256 :
      (DEPTH == 128) ? 64 : (DEPTH == 64) ? MACRO_W_64 : WIDTH;
  localparam MACRO_COLS = columns(WIDTH, MACRO_W);
  localparam PAD_W = MACRO_COLS * MACRO_W;
`ifdef CW_FAKERAM
  localparam USE_MACRO = (DEPTH == 2048) || (DEPTH == 256) || (DEPTH == 128) || (DEPTH == 64);
`else
  localparam USE_MACRO = 0;
`endif

  input wire clk;
  input wire ram_en;
  input wire ram_we;
  input wire [ADDR_W-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output wire [WIDTH-1:0] ram_rdata;

  genvar col;
  generate
    if (USE_MACRO) begin : gen_macro
      wire [PAD_W-1:0] macro_wdata;
      wire [PAD_W-1:0] macro_rdata;

      assign macro_wdata = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
      assign ram_rdata   = macro_rdata[WIDTH-1:0];

      for (col = 0; col < MACRO_COLS; col = col + 1) begin : gen_col
        if (MACRO_W == 39) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(ram_en),
              .we_in(ram_we),
              .addr_in(ram_addr),
              .wd_in(macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(macro_rdata[col*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_W == 32) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(ram_en),
              .we_in(ram_we),
              .addr_in(ram_addr),
              .wd_in(macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(macro_rdata[col*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_W == 34) begin : gen_256x34
          fakeram7_256x34 u_macro (
              .clk(clk),
              .ce_in(ram_en),
              .we_in(ram_we),
              .addr_in(ram_addr),
              .wd_in(macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(macro_rdata[col*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_W == 64) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(ram_en),
              .we_in(ram_we),
              .addr_in(ram_addr),
              .wd_in(macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(macro_rdata[col*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_W == 21) begin : gen_64x21
          fakeram7_64x21 u_macro (
              .clk(clk),
              .ce_in(ram_en),
              .we_in(ram_we),
              .addr_in(ram_addr),
              .wd_in(macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(macro_rdata[col*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_W == 25) begin : gen_64x25
          fakeram7_64x25 u_macro (
              .clk(clk),
              .ce_in(ram_en),
              .we_in(ram_we),
              .addr_in(ram_addr),
              .wd_in(macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(macro_rdata[col*MACRO_W+:MACRO_W])
          );
        end else begin : gen_64x28
          fakeram7_64x28 u_macro (
              .clk(clk),
              .ce_in(ram_en),
              .we_in(ram_we),
              .addr_in(ram_addr),
              .wd_in(macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(macro_rdata[col*MACRO_W+:MACRO_W])
          );
        end
      end
    end else begin : gen_model
      // simulation model, also the flop array for shapes without a macro
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            ram_mem[ram_addr] <= ram_wdata;
          end
          ram_rdata_q <= ram_mem[ram_addr];
        end
      end

      assign ram_rdata = ram_rdata_q;
    end
  endgenerate

endmodule
