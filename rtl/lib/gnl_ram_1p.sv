// One-port RAM. Read data appears the cycle after a read and is held until
// the next read. With GNL_ASAP7_MACROS defined, arrays above 4,096 bits are
// tiled from the ASAP7 fakeram macro that takes the least floorplan area, and
// smaller arrays stay in flops.
module gnl_ram_1p #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

`ifdef GNL_ASAP7_MACROS
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Macro table
  localparam gnl_ram_pkg::macro_table_t MACROS = '{
      0: '{depth: 64, width: 21, x_nm: 5510, y_nm: 11200},
      1: '{depth: 64, width: 25, x_nm: 13110, y_nm: 6000},
      2: '{depth: 64, width: 28, x_nm: 14630, y_nm: 6000},
      3: '{depth: 64, width: 256, x_nm: 33250, y_nm: 46800},
      4: '{depth: 128, width: 64, x_nm: 16720, y_nm: 21600},
      5: '{depth: 256, width: 32, x_nm: 8360, y_nm: 42000},
      6: '{depth: 256, width: 34, x_nm: 8930, y_nm: 42000},
      7: '{depth: 256, width: 256, x_nm: 33250, y_nm: 84000},
      8: '{depth: 2048, width: 39, x_nm: 20330, y_nm: 166600},
      default: '0
  };

  if (!USE_MACRO) begin : g_model
    logic [WIDTH-1:0] mem          [DEPTH];
    logic             unused_rst_n;

    // Nothing in the model needs a reset
    assign unused_rst_n = i_rst_n;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else if (32'(i_addr) < DEPTH) begin
          o_rdata <= mem[i_addr];
        end else begin
          o_rdata <= '0;
        end
      end
    end
  end else begin : g_macro
    localparam int unsigned KIND = gnl_ram_pkg::best_kind(WIDTH, DEPTH, MACROS);
    localparam int unsigned MW = MACROS[KIND].width;
    localparam int unsigned MD = MACROS[KIND].depth;
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned COLS = (WIDTH + MW - 1) / MW;
    localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned BW = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned BANKS = 1 << BW;

    logic [    MAW-1:0]              macro_addr;
    logic [     BW-1:0]              bank;
    logic [     BW-1:0]              bank_r;
    logic                            read_r;
    logic [COLS*MW-1:0]              wdata_pad;
    logic [  BANKS-1:0][COLS*MW-1:0] rdata_bank;
    logic [  WIDTH-1:0]              hold_r;

    // Address split
    if (ROWS > 1) begin : g_bank
      assign bank       = BW'(i_addr >> MAW);
      assign macro_addr = i_addr[MAW-1:0];
    end else begin : g_one_bank
      assign bank       = '0;
      assign macro_addr = MAW'(i_addr);
    end

    assign wdata_pad = (COLS * MW)'(i_wdata);

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic ce;
      assign ce = i_en && (bank == BW'(row));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MW-1:0] wd;
        logic [MW-1:0] rd;
        assign wd = wdata_pad[col*MW+:MW];
        assign rdata_bank[row][col*MW+:MW] = rd;

        case (KIND)
          0: begin : g_kind
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_kind
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_kind
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_kind
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_kind
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_kind
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : g_kind
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : g_kind
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_kind
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

    // A bank number past the last row reads zero, as an out-of-range read of
    // the model does.
    for (genvar row = ROWS; row < BANKS; row++) begin : g_no_row
      assign rdata_bank[row] = '0;
    end

    // Bank select and read hold. A macro's output is only good the cycle
    // after a read, so the wrapper keeps the last read word itself.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_r <= 1'b0;
        bank_r <= '0;
      end else begin
        read_r <= i_en && !i_we;
        if (i_en && !i_we) begin
          bank_r <= bank;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      hold_r <= o_rdata;
    end

    assign o_rdata = read_r ? WIDTH'(rdata_bank[bank_r]) : hold_r;
  end

`ifndef SYNTHESIS
  // Access checks
  a_addr_range :
  assert property (@(posedge i_clk) (i_en === 1'b1) |-> (32'(i_addr) < DEPTH))
  else $error("gnl_ram_1p: address %0d beyond depth %0d", i_addr, DEPTH);
`endif

endmodule
