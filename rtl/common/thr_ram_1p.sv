`include "thr_assert.svh"

module thr_ram_1p #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(WORDS)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned AddrWidth = unsigned'($clog2(WORDS));
  localparam int unsigned MacroCount = 15;

  // single-port macros, footprint in units of 10 nm
  localparam int unsigned MacroWords[MacroCount] = '{
      128,
      2048,
      256,
      256,
      256,
      64,
      64,
      64,
      64,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int unsigned MacroBits[MacroCount] = '{
      64,
      39,
      256,
      32,
      34,
      21,
      25,
      256,
      28,
      128,
      64,
      46,
      8,
      20,
      22
  };
  localparam longint unsigned MacroWidth[MacroCount] = '{
      1672,
      2033,
      3325,
      836,
      893,
      551,
      1311,
      3325,
      1463,
      1672,
      1672,
      608,
      418,
      532,
      589
  };
  localparam longint unsigned MacroHeight[MacroCount] = '{
      2160,
      16660,
      8400,
      4200,
      4200,
      1120,
      600,
      4680,
      600,
      8400,
      4200,
      1120,
      4200,
      1120,
      1120
  };

  `include "common/thr_ram_tiling.svh"

  if (WORDS < 2) begin : g_bad_words
    $error("thr_ram_1p needs at least two words");
  end

  if (WORDS * WIDTH <= FlopLimit) begin : g_flops
    logic [WIDTH-1:0] mem_q[WORDS];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    logic [PaddedWidth-1:0] wdata_padded;
    // verilator lint_off UNUSEDSIGNAL
    // the padding bits of the last column are never read
    logic [MuxRows-1:0][PaddedWidth-1:0] row_rdata;
    // verilator lint_on UNUSEDSIGNAL
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic read_q;
    logic [WIDTH-1:0] hold_q;

    assign wdata_padded = PaddedWidth'(wdata_i);

    // address split, the macro may be deeper than the array
    if (AddrWidth > MacroAddrWidth) begin : g_rows
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign row = RowWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_row
      assign macro_addr = MacroAddrWidth'(addr_i);
      assign row = '0;
    end

    // rows past the last one read as zero, so that the mux has no open index
    if (MuxRows > Rows) begin : g_unused_rows
      assign row_rdata[MuxRows-1:Rows] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic select;
      assign select = req_i && row == RowWidth'(unsigned'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [MacroWordBits-1:0] wd;
        logic [MacroWordBits-1:0] rd;
        assign wd = wdata_padded[c*MacroWordBits+:MacroWordBits];
        assign row_rdata[r][c*MacroWordBits+:MacroWordBits] = rd;

        case (Macro)
          0: begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          1: begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          2: begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          3: begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          4: begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          5: begin : g_fakeram7_64x21
            fakeram7_64x21 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          6: begin : g_fakeram7_64x25
            fakeram7_64x25 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          7: begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          8: begin : g_fakeram7_64x28
            fakeram7_64x28 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          9: begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          10: begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          11: begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          12: begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          13: begin : g_fakeram_64x20
            fakeram_64x20 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          default:
          begin : g_fakeram_64x22
            fakeram_64x22 u_macro (
                .clk(clk_i),
                .ce_in(select),
                .we_in(we_i),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
        endcase
      end
    end

    // The macro output is not defined after a write, so the last read word is held here.
    // There is no reset port. Before the first read rdata_o is undefined, whatever read_q holds.
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
      if (read_q) begin
        hold_q <= rdata_o;
      end
    end

    assign rdata_o = read_q ? row_rdata[read_row_q][WIDTH-1:0] : hold_q;

    `THR_COVER(write_after_read, read_q && req_i && we_i, clk_i, 1'b1)
  end

  // checks
  if ((1 << AddrWidth) != WORDS) begin : g_range_check
    `THR_ASSERT(address_in_range, req_i |-> addr_i < AddrWidth'(WORDS), clk_i, 1'b1)
  end
  `THR_COVER(read_seen, req_i && !we_i, clk_i, 1'b1)

endmodule
