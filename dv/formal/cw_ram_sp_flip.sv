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

  localparam ADDR_W = clog2(DEPTH);

  input wire clk;
  input wire ram_en;
  input wire ram_we;
  input wire [ADDR_W-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output wire [WIDTH-1:0] ram_rdata;

  // left undriven, so the proof flow makes it free in every cycle; the bench constrains it
  wire [WIDTH-1:0] ram_flip;

`ifdef CW_FORMAL_FREE_RAM
  localparam FREE = 1;
`elsif CW_FORMAL_FREE_DEPTH
  localparam FREE = (DEPTH == `CW_FORMAL_FREE_DEPTH);
`else
  localparam FREE = 0;
`endif

  generate
    if (FREE) begin : g_free
      // read data entirely free, for the proofs that do not depend on the stored entries
      assign ram_rdata = ram_flip;

      wire ram_unused = &{1'b0, clk, ram_en, ram_we, ram_addr, ram_wdata};
    end else begin : g_stored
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

      assign ram_rdata = ram_rdata_q ^ ram_flip;

      // stored words for the bench's lemmas
      wire [DEPTH*WIDTH-1:0] ram_image;
      genvar word;
      for (word = 0; word < DEPTH; word = word + 1) begin : g_image
        assign ram_image[word*WIDTH+:WIDTH] = ram_mem[word];
      end
    end
  endgenerate

endmodule
