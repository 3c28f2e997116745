`include "thr_assert.svh"

module thr_ram_1r1w #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(WORDS)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(WORDS)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i
);

  localparam int unsigned AddrWidth = unsigned'($clog2(WORDS));
  localparam int unsigned MacroCount = 3;

  // one-read, one-write macros, footprint in units of 10 nm
  localparam int unsigned MacroWords[MacroCount] = '{128, 32, 64};
  localparam int unsigned MacroBits[MacroCount] = '{64, 46, 64};
  localparam longint unsigned MacroWidth[MacroCount] = '{836, 608, 836};
  localparam longint unsigned MacroHeight[MacroCount] = '{3360, 1680, 2800};

  `include "common/thr_ram_tiling.svh"

  if (WORDS < 2) begin : g_bad_words
    $error("thr_ram_1r1w needs at least two words");
  end

  if (WORDS * WIDTH <= FlopLimit) begin : g_flops
    logic [WIDTH-1:0] mem_q[WORDS];
    logic [WIDTH-1:0] rdata_q;

    // a read of the address being written returns the old word
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    logic [PaddedWidth-1:0] wdata_padded;
    // verilator lint_off UNUSEDSIGNAL
    // the padding bits of the last column are never read
    logic [MuxRows-1:0][PaddedWidth-1:0] row_rdata;
    // verilator lint_on UNUSEDSIGNAL
    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row_q;
    logic read_q;
    logic [WIDTH-1:0] hold_q;

    assign wdata_padded = PaddedWidth'(wdata_i);

    // address split, the macro may be deeper than the array
    if (AddrWidth > MacroAddrWidth) begin : g_rows
      assign macro_raddr = raddr_i[MacroAddrWidth-1:0];
      assign macro_waddr = waddr_i[MacroAddrWidth-1:0];
      assign read_row = RowWidth'(raddr_i[AddrWidth-1:MacroAddrWidth]);
      assign write_row = RowWidth'(waddr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_row
      assign macro_raddr = MacroAddrWidth'(raddr_i);
      assign macro_waddr = MacroAddrWidth'(waddr_i);
      assign read_row = '0;
      assign write_row = '0;
    end

    // rows past the last one read as zero, so that the mux has no open index
    if (MuxRows > Rows) begin : g_unused_rows
      assign row_rdata[MuxRows-1:Rows] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic read_select;
      logic write_select;
      assign read_select  = re_i && read_row == RowWidth'(unsigned'(r));
      assign write_select = we_i && write_row == RowWidth'(unsigned'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [MacroWordBits-1:0] wd;
        logic [MacroWordBits-1:0] rd;
        assign wd = wdata_padded[c*MacroWordBits+:MacroWordBits];
        assign row_rdata[r][c*MacroWordBits+:MacroWordBits] = rd;

        // The write mask is tied to all ones, taken as active high. Collisions return the old
        // word, as the macro model assumes.
        case (Macro)
          0: begin : g_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk_i),
                .ren_in(read_select),
                .raddr_in(macro_raddr),
                .rdata_out(rd),
                .wclk(clk_i),
                .wen_in(write_select),
                .waddr_in(macro_waddr),
                .wdata_in(wd),
                .wmask_in('1)
            );
          end
          1: begin : g_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk_i),
                .ren_in(read_select),
                .raddr_in(macro_raddr),
                .rdata_out(rd),
                .wclk(clk_i),
                .wen_in(write_select),
                .waddr_in(macro_waddr),
                .wdata_in(wd),
                .wmask_in('1)
            );
          end
          default:
          begin : g_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk_i),
                .ren_in(read_select),
                .raddr_in(macro_raddr),
                .rdata_out(rd),
                .wclk(clk_i),
                .wen_in(write_select),
                .waddr_in(macro_waddr),
                .wdata_in(wd),
                .wmask_in('1)
            );
          end
        endcase
      end
    end

    // The macro output is not defined after an idle cycle, so the last read word is held here.
    // There is no reset port. Before the first read rdata_o is undefined, whatever read_q holds.
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (re_i) begin
        read_row_q <= read_row;
      end
      if (read_q) begin
        hold_q <= rdata_o;
      end
    end

    assign rdata_o = read_q ? row_rdata[read_row_q][WIDTH-1:0] : hold_q;

    `THR_COVER(idle_after_read, read_q && !re_i, clk_i, 1'b1)
  end

  // checks
  if ((1 << AddrWidth) != WORDS) begin : g_range_check
    `THR_ASSERT(read_address_in_range, re_i |-> raddr_i < AddrWidth'(WORDS), clk_i, 1'b1)
    `THR_ASSERT(write_address_in_range, we_i |-> waddr_i < AddrWidth'(WORDS), clk_i, 1'b1)
  end
  `THR_COVER(same_address, re_i && we_i && raddr_i == waddr_i, clk_i, 1'b1)

endmodule
