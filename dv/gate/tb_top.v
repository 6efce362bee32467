`timescale 1ns / 1ps

module tb_top;

  `include "cw_params.vh"
  `include "cw_regmap.vh"
  `include "cw_fault.vh"

  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam TCM_WORDS = 16384;
  localparam EXPECT_MAX = 1024;
  localparam LINE_CHARS = 256;
  localparam TOKEN_CHARS = 32;
  localparam TOKENS = 8;
  localparam [31:0] ID_VALUE = 32'h4357_0100;
  localparam [31:0] END_ADDR = 32'h4000_0000;
  localparam [31:0] RAM_BASE = 32'h6000_0000;
  localparam RAM_WORDS = 512;
  localparam [1:0] AXI_OKAY = 2'b00;
  localparam [1:0] AXI_SLVERR = 2'b10;
  localparam [1:0] AXI_DECERR = 2'b11;

  reg clk;
  reg por_n;
  reg rst_n;

  // inputs
  reg axi_awready;
  reg axi_wready;
  reg [CW_AXI_ID_W-1:0] axi_bid;
  reg [1:0] axi_bresp;
  reg axi_bvalid;
  reg axi_arready;
  reg [CW_AXI_ID_W-1:0] axi_rid;
  reg [CW_AXI_DATA_W-1:0] axi_rdata;
  reg [1:0] axi_rresp;
  reg axi_rlast;
  reg axi_rvalid;
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [CW_APB_ADDR_W-1:0] apb_paddr;
  reg [CW_APB_DATA_W-1:0] apb_pwdata;
  reg [3:0] apb_pstrb;
  reg [2:0] apb_pprot;
  reg [1:0] irq_ext;
  reg [1:0] irq_timer;
  reg [1:0] irq_soft;
  reg [1:0] debug_req;
  reg [CW_XLEN-1:0] mtime;

  // outputs
  wire [CW_AXI_ID_W-1:0] axi_awid;
  wire [CW_ADDR_W-1:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_awlock;
  wire [3:0] axi_awcache;
  wire [2:0] axi_awprot;
  wire [3:0] axi_awqos;
  wire axi_awvalid;
  wire [CW_AXI_DATA_W-1:0] axi_wdata;
  wire [CW_STRB_W-1:0] axi_wstrb;
  wire axi_wlast;
  wire axi_wvalid;
  wire axi_bready;
  wire [CW_AXI_ID_W-1:0] axi_arid;
  wire [CW_ADDR_W-1:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_arlock;
  wire [3:0] axi_arcache;
  wire [2:0] axi_arprot;
  wire [3:0] axi_arqos;
  wire axi_arvalid;
  wire axi_rready;
  wire apb_pready;
  wire [CW_APB_DATA_W-1:0] apb_prdata;
  wire apb_pslverr;
  wire fault_irq;
  wire err_pin;
  wire safe_state;

  cw_dcls_top u_dut (
      .clk(clk),
      .por_n(por_n),
      .rst_n(rst_n),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock(axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awqos(axi_awqos),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock(axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_arqos(axi_arqos),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq_ext(irq_ext),
      .irq_timer(irq_timer),
      .irq_soft(irq_soft),
      .debug_req(debug_req),
      .mtime(mtime),
      .fault_irq(fault_irq),
      .err_pin(err_pin),
      .safe_state(safe_state)
  );

  always #(HALF_PERIOD) clk = !clk;

  integer cycle;
  integer errors;
  integer timeout;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // apb master
  reg [CW_APB_DATA_W-1:0] apb_data;
  reg apb_error;

  task apb_transfer;
    input write;
    input [CW_APB_ADDR_W-1:0] addr;
    input [CW_APB_DATA_W-1:0] data;
    input [3:0] strb;
    begin
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = write;
      apb_paddr = addr;
      apb_pwdata = data;
      apb_pstrb = write ? strb : 4'b0000;
      @(negedge clk);
      apb_penable = 1'b1;
      @(posedge clk);
      while (apb_pready !== 1'b1 && cycle < timeout) begin
        @(posedge clk);
      end
      if (apb_pready !== 1'b1) begin
        $display("gate-top: FAIL, no apb_pready for 0x%05x by cycle %0d", addr, cycle);
        $finish;
      end
      apb_data  = apb_prdata;
      apb_error = apb_pslverr;
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
    end
  endtask

  // axi memory and host page, one transaction at a time, each answered as its expected access says
  reg [63:0] ram[0:RAM_WORDS-1];
  reg [31:0] write_addr;
  reg [2:0] write_size;
  reg write_addr_seen;
  reg [63:0] write_data;
  reg [7:0] write_strb;
  reg write_data_seen;
  reg end_seen;
  reg [31:0] end_code;
  reg [63:0] read_word;
  integer lane;

  // expected accesses in the form of the top-level lists: R|W address bytes data|- [response] [*repeat],
  // a per-address line and # comments
  reg expect_write[0:EXPECT_MAX-1];
  reg [31:0] expect_addr[0:EXPECT_MAX-1];
  integer expect_size[0:EXPECT_MAX-1];
  reg [63:0] expect_data[0:EXPECT_MAX-1];
  reg expect_any_data[0:EXPECT_MAX-1];
  reg [1:0] expect_resp[0:EXPECT_MAX-1];
  reg expect_used[0:EXPECT_MAX-1];
  reg [31:0] expect_status;
  reg per_address;
  integer expect_count;
  integer seen_count;
  integer used_count;
  integer entry;
  integer search;

  function [63:0] field;
    input [63:0] data;
    input [31:0] addr;
    input [2:0] size;
    begin
      field = data >> (8 * addr[2:0]);
      if (size < 3'd3) begin
        field = field & ((64'd1 << (8 << size)) - 64'd1);
      end
    end
  endfunction

  function in_ram;
    input [31:0] addr;
    begin
      in_ram = addr >= RAM_BASE && addr < RAM_BASE + 8 * RAM_WORDS;
    end
  endfunction

  // In per-address order the access is held against the first unused entry of its address,
  // otherwise against the next entry of the list.
  task lookup;
    input [31:0] addr;
    begin
      entry = -1;
      if (per_address) begin
        for (search = expect_count - 1; search >= 0; search = search - 1) begin
          if (!expect_used[search] && expect_addr[search] === addr) begin
            entry = search;
          end
        end
      end else if (seen_count < expect_count) begin
        entry = seen_count;
      end
    end
  endtask

  // response of the entry found by lookup, OKAY for an unexpected access
  function [1:0] entry_resp;
    input integer index;
    begin
      entry_resp = index < 0 ? AXI_OKAY : expect_resp[index];
    end
  endfunction

  task record;
    input write;
    input [31:0] addr;
    input [2:0] size;
    input [63:0] value;
    begin
      if (entry < 0) begin
        $display("gate-top: unexpected access %s 0x%08x at cycle %0d", write ? "W" : "R", addr,
                 cycle);
        errors = errors + 1;
      end else begin
        expect_used[entry] = 1'b1;
        used_count = used_count + 1;
        if (expect_write[entry] !== write || expect_addr[entry] !== addr ||
            expect_size[entry] !== (1 << size) ||
            (!expect_any_data[entry] && expect_data[entry] !== value)) begin
          $display("gate-top: access %0d is %s 0x%08x %0d 0x%0h, expected %s 0x%08x %0d 0x%0h",
                   seen_count, write ? "W" : "R", addr, 1 << size, value,
                   expect_write[entry] ? "W" : "R", expect_addr[entry], expect_size[entry],
                   expect_data[entry]);
          errors = errors + 1;
        end
      end
      seen_count = seen_count + 1;
    end
  endtask

  always @(posedge clk) begin
    if (por_n === 1'b1 && rst_n === 1'b1) begin
      if (axi_awvalid === 1'b1 && axi_awready) begin
        write_addr <= axi_awaddr;
        write_size <= axi_awsize;
        write_addr_seen <= 1'b1;
      end
      if (axi_wvalid === 1'b1 && axi_wready) begin
        write_data <= axi_wdata;
        write_strb <= axi_wstrb;
        write_data_seen <= 1'b1;
      end
      if (write_addr_seen && write_data_seen && !axi_bvalid) begin
        write_addr_seen <= 1'b0;
        write_data_seen <= 1'b0;
        lookup(write_addr);
        axi_bvalid <= 1'b1;
        axi_bresp  <= entry_resp(entry);
        record(1'b1, write_addr, write_size, field(write_data, write_addr, write_size));

        // a write answered with an error leaves the memory as it was
        if (in_ram(write_addr) && entry_resp(entry) == AXI_OKAY) begin
          for (lane = 0; lane < 8; lane = lane + 1) begin
            if (write_strb[lane]) begin
              ram[(write_addr-RAM_BASE)>>3][8*lane+:8] <= write_data[8*lane+:8];
            end
          end
        end else if ({write_addr[31:3], 3'b000} == END_ADDR && !end_seen) begin
          end_seen <= 1'b1;
          end_code <= field(write_data, write_addr, write_size);
        end
      end
      if (axi_bvalid && axi_bready === 1'b1) begin
        axi_bvalid <= 1'b0;
      end

      // A device read outside the memory returns the data of its entry, so that a program
      // that reads back its own device writes finds them.
      if (axi_arvalid === 1'b1 && axi_arready && !axi_rvalid) begin
        lookup(axi_araddr);
        if (in_ram(axi_araddr)) begin
          read_word = ram[(axi_araddr-RAM_BASE)>>3];
        end else if (entry >= 0 && !expect_any_data[entry]) begin
          read_word = expect_data[entry] << (8 * axi_araddr[2:0]);
        end else begin
          read_word = 64'd0;
        end
        axi_rvalid <= 1'b1;
        axi_rdata  <= read_word;
        axi_rresp  <= entry_resp(entry);
        record(1'b0, axi_araddr, axi_arsize, field(read_word, axi_araddr, axi_arsize));
      end
      if (axi_rvalid && axi_rready === 1'b1) begin
        axi_rvalid <= 1'b0;
      end
    end
  end

  // Program image, 32-bit words from the base of each tcm. Zero words are not
  // loaded, because the initialization sweep has already written them.
  reg [31:0] itcm_image[0:TCM_WORDS-1];
  reg [31:0] dtcm_image[0:TCM_WORDS-1];
  integer itcm_words;
  integer dtcm_words;
  integer word;
  integer file;
  integer line_number;
  integer tokens_read;
  integer repeat_count;
  integer matched;
  reg [7:0] leading;
  integer character;
  reg in_comment;
  reg [8*LINE_CHARS-1:0] line_text;
  reg [8*TOKEN_CHARS-1:0] token[0:TOKENS-1];
  reg [8*TOKEN_CHARS-1:0] count_text;
  reg [8*TOKEN_CHARS-1:0] rest;
  reg [31:0] line_addr;
  integer line_size;
  reg [63:0] line_data;
  reg line_any_data;
  reg [1:0] line_resp;
  integer copy;

  // first character of a token, which is held right-aligned
  function [7:0] first_char;
    input [8*TOKEN_CHARS-1:0] text;
    integer index;
    begin
      first_char = 8'd0;
      for (index = 0; index < TOKEN_CHARS; index = index + 1) begin
        if (text[8*index+:8] != 8'd0) begin
          first_char = text[8*index+:8];
        end
      end
    end
  endfunction

  task parse_fail;
    input [8*64-1:0] reason;
    begin
      $display("gate-top: FAIL, expect.axi line %0d: %0s", line_number, reason);
      $finish;
    end
  endtask

  // a number written as 0x<hex> or <decimal>, with nothing after it
  task parse_number;
    input [8*TOKEN_CHARS-1:0] text;
    output [63:0] value;
    begin
      value   = 64'd0;
      leading = first_char(text);
      matched = $sscanf(text, "0x%h%s", value, rest);
      if (matched != 1 && leading >= "0" && leading <= "9") begin
        matched = $sscanf(text, "%d%s", value, rest);
      end
      if (matched != 1) begin
        parse_fail("unparsed number");
      end
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    clk = 1'b0;
    seen_count = 0;
    used_count = 0;
    expect_count = 0;
    end_seen = 1'b0;
    write_addr_seen = 1'b0;
    write_data_seen = 1'b0;
    for (word = 0; word < RAM_WORDS; word = word + 1) begin
      ram[word] = 64'd0;
    end

    if (!$value$plusargs("timeout=%d", timeout)) begin
      timeout = 200000;
    end
    if (!$value$plusargs(
            "itcm_words=%d", itcm_words
        ) || !$value$plusargs(
            "dtcm_words=%d", dtcm_words
        )) begin
      $display("gate-top: FAIL, +itcm_words and +dtcm_words are required");
      $finish;
    end
    $readmemh("itcm.hex", itcm_image, 0, TCM_WORDS - 1);
    if (dtcm_words > 0) begin
      $readmemh("dtcm.hex", dtcm_image, 0, TCM_WORDS - 1);
    end
    file = $fopen("expect.axi", "r");
    if (file == 0) begin
      $display("gate-top: FAIL, no expected access list");
      $finish;
    end
    per_address = 1'b0;
    line_number = 0;
    while ($fgets(
        line_text, file
    ) != 0) begin
      line_number = line_number + 1;

      // comment to the end of the line
      in_comment  = 1'b0;
      for (character = LINE_CHARS - 1; character >= 0; character = character - 1) begin
        if (line_text[8*character+:8] == "#") begin
          in_comment = 1'b1;
        end
        if (in_comment && line_text[8*character+:8] != 8'd0) begin
          line_text[8*character+:8] = " ";
        end
      end
      if (line_text[8*LINE_CHARS-8+:8] != 8'd0) begin
        parse_fail("line too long");
      end

      for (character = 0; character < TOKENS; character = character + 1) begin
        token[character] = {8 * TOKEN_CHARS{1'b0}};
      end
      tokens_read = $sscanf(
          line_text,
          "%s %s %s %s %s %s %s %s",
          token[0],
          token[1],
          token[2],
          token[3],
          token[4],
          token[5],
          token[6],
          token[7]
      );
      if (tokens_read < 0) begin
        tokens_read = 0;
      end
      if (tokens_read > TOKENS - 1) begin
        parse_fail("too many fields");
      end

      // repeat count
      repeat_count = 1;
      if (tokens_read > 0 && first_char(token[tokens_read-1]) == "*") begin
        count_text = token[tokens_read-1];
        matched = $sscanf(count_text, "*%d%s", repeat_count, rest);
        if (matched != 1 || repeat_count < 1) begin
          parse_fail("unparsed repeat count");
        end
        tokens_read = tokens_read - 1;
      end

      if (tokens_read == 1 && repeat_count == 1 && token[0] == "per-address") begin
        per_address = 1'b1;
      end else if (tokens_read > 0 || repeat_count != 1) begin
        if (tokens_read < 3 || tokens_read > 5 || (token[0] != "R" && token[0] != "W")) begin
          parse_fail("expected R or W, address, bytes, data, response");
        end
        parse_number(token[1], line_data);
        line_addr = line_data[31:0];
        parse_number(token[2], line_data);
        line_size = line_data;
        if (line_size != 1 && line_size != 2 && line_size != 4 && line_size != 8) begin
          parse_fail("size is not 1, 2, 4 or 8 bytes");
        end
        line_any_data = 1'b1;
        line_data = 64'd0;
        if (tokens_read > 3 && token[3] != "-") begin
          line_any_data = 1'b0;
          parse_number(token[3], line_data);
        end

        line_resp = AXI_OKAY;
        if (tokens_read > 4) begin
          if (token[4] == "SLVERR") begin
            line_resp = AXI_SLVERR;
          end else if (token[4] == "DECERR") begin
            line_resp = AXI_DECERR;
          end else if (token[4] != "OKAY") begin
            parse_fail("unknown response");
          end
        end

        for (copy = 0; copy < repeat_count; copy = copy + 1) begin
          if (expect_count >= EXPECT_MAX) begin
            parse_fail("more accesses than the testbench holds");
          end
          expect_write[expect_count] = (token[0] == "W");
          expect_addr[expect_count] = line_addr;
          expect_size[expect_count] = line_size;
          expect_data[expect_count] = line_data;
          expect_any_data[expect_count] = line_any_data;
          expect_resp[expect_count] = line_resp;
          expect_used[expect_count] = 1'b0;
          expect_count = expect_count + 1;
        end
      end
    end
    $fclose(file);
    $display("gate-top: %0d expected accesses%0s", expect_count,
             per_address ? ", per address" : "");

    // an error response records BUS_ERROR and nothing else
    expect_status = 32'd0;
    for (copy = 0; copy < expect_count; copy = copy + 1) begin
      if (expect_resp[copy] != AXI_OKAY) begin
        expect_status[CW_FAULT_BUS_ERROR] = 1'b1;
      end
    end

    // x start, then both resets
    por_n = 1'bx;
    rst_n = 1'bx;
    axi_awready = 1'bx;
    axi_wready = 1'bx;
    axi_bid = {CW_AXI_ID_W{1'bx}};
    axi_bresp = 2'bxx;
    axi_bvalid = 1'bx;
    axi_arready = 1'bx;
    axi_rid = {CW_AXI_ID_W{1'bx}};
    axi_rdata = {CW_AXI_DATA_W{1'bx}};
    axi_rresp = 2'bxx;
    axi_rlast = 1'bx;
    axi_rvalid = 1'bx;
    apb_psel = 1'bx;
    apb_penable = 1'bx;
    apb_pwrite = 1'bx;
    apb_paddr = {CW_APB_ADDR_W{1'bx}};
    apb_pwdata = {CW_APB_DATA_W{1'bx}};
    apb_pstrb = 4'bxxxx;
    apb_pprot = 3'bxxx;
    irq_ext = 2'bxx;
    irq_timer = 2'bxx;
    irq_soft = 2'bxx;
    debug_req = 2'bxx;
    mtime = {CW_XLEN{1'bx}};
    repeat (2) @(negedge clk);
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES - 1) @(negedge clk);
    axi_awready = 1'b1;
    axi_wready = 1'b1;
    axi_bid = {CW_AXI_ID_W{1'b0}};
    axi_bresp = 2'b00;
    axi_bvalid = 1'b0;
    axi_arready = 1'b1;
    axi_rid = {CW_AXI_ID_W{1'b0}};
    axi_rdata = {CW_AXI_DATA_W{1'b0}};
    axi_rresp = 2'b00;
    axi_rlast = 1'b1;
    axi_rvalid = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = {CW_APB_ADDR_W{1'b0}};
    apb_pwdata = {CW_APB_DATA_W{1'b0}};
    apb_pstrb = 4'b0000;
    apb_pprot = 3'b000;
    irq_ext = 2'b00;
    irq_timer = 2'b00;
    irq_soft = 2'b00;
    debug_req = 2'b00;
    mtime = {CW_XLEN{1'b0}};
    @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;

    // The slave decodes a transfer in its setup cycle, so the first one waits
    // until the functional domain has left reset.
    repeat (RESET_CYCLES) @(negedge clk);

    // boot
    apb_transfer(1'b0, CW_APB_REGS_BASE + CW_REG_ID, 32'd0, 4'd0);
    if (apb_error !== 1'b0 || apb_data !== ID_VALUE) begin
      $display("gate-top: ID reads 0x%08x, slverr %b", apb_data, apb_error);
      errors = errors + 1;
    end
    apb_data = 32'd0;
    while (apb_data[CW_STATUS_INIT_DONE] !== 1'b1 && cycle < timeout) begin
      apb_transfer(1'b0, CW_APB_REGS_BASE + CW_REG_STATUS, 32'd0, 4'd0);
    end
    $display("gate-top: TCM init done at cycle %0d", cycle);
    $fflush;
    for (word = 0; word < itcm_words; word = word + 1) begin
      if (itcm_image[word] != 32'd0) begin
        apb_transfer(1'b1, CW_APB_ITCM_BASE + 4 * word, itcm_image[word], 4'hF);
        if (apb_error !== 1'b0) begin
          $display("gate-top: ITCM window write %0d answered PSLVERR", word);
          errors = errors + 1;
        end
      end
    end
    for (word = 0; word < dtcm_words; word = word + 1) begin
      if (dtcm_image[word] != 32'd0) begin
        apb_transfer(1'b1, CW_APB_DTCM_BASE + 4 * word, dtcm_image[word], 4'hF);
        if (apb_error !== 1'b0) begin
          $display("gate-top: DTCM window write %0d answered PSLVERR", word);
          errors = errors + 1;
        end
      end
    end
    apb_transfer(1'b0, CW_APB_ITCM_BASE, 32'd0, 4'd0);
    if (apb_error !== 1'b0 || apb_data !== itcm_image[0]) begin
      $display("gate-top: ITCM readback 0x%08x, expected 0x%08x", apb_data, itcm_image[0]);
      errors = errors + 1;
    end
    apb_transfer(1'b1, CW_APB_REGS_BASE + CW_REG_CTRL, 32'd1 << CW_CTRL_RUN, 4'hF);
    $display("gate-top: RUN set at cycle %0d", cycle);
    $fflush;

    // run to the end store
    while (!end_seen && cycle < timeout) begin
      @(negedge clk);
      if (safe_state !== 1'b0) begin
        $display("gate-top: safe_state is %b at cycle %0d", safe_state, cycle);
        errors   = errors + 1;
        end_seen = 1'b1;
      end
    end
    repeat (8) @(negedge clk);
    apb_transfer(1'b0, CW_APB_REGS_BASE + CW_REG_FAULT_STATUS, 32'd0, 4'd0);
    if (apb_error !== 1'b0 || apb_data !== expect_status) begin
      $display("gate-top: FAULT_STATUS reads 0x%08x, expected 0x%08x", apb_data, expect_status);
      errors = errors + 1;
    end
    if (used_count != expect_count || seen_count != expect_count) begin
      $display("gate-top: %0d of %0d expected accesses seen, %0d accesses in all", used_count,
               expect_count, seen_count);
      errors = errors + 1;
    end
    if (!end_seen || end_code !== 32'd0) begin
      $display("gate-top: no end store with code 0 by cycle %0d", cycle);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("gate-top: PASS at cycle %0d", cycle);
    end else begin
      $display("gate-top: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
