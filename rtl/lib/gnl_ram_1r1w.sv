// Two-port RAM with one write and one read port on one clock. Read data
// appears the cycle after a read and is held until the next read. With
// GNL_ASAP7_MACROS defined, arrays above 4,096 bits are tiled from the ASAP7
// register file that takes the least floorplan area, and smaller arrays stay
// in flops.
module gnl_ram_1r1w #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 128,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_we,
    input  logic [   AW-1:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic             i_re,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);

`ifdef GNL_ASAP7_MACROS
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Register-file table
  localparam gnl_ram_pkg::macro_table_t MACROS = '{
      0: '{depth: 32, width: 46, x_nm: 6080, y_nm: 16800},
      1: '{depth: 64, width: 64, x_nm: 8360, y_nm: 28000},
      2: '{depth: 128, width: 64, x_nm: 8360, y_nm: 33600},
      default: '0
  };

  if (!USE_MACRO) begin : g_model
    logic [WIDTH-1:0] mem          [DEPTH];
    logic             unused_rst_n;

    // Nothing in the model needs a reset
    assign unused_rst_n = i_rst_n;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        if (32'(i_raddr) < DEPTH) begin
          o_rdata <= mem[i_raddr];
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

    logic [    MAW-1:0]              macro_waddr;
    logic [    MAW-1:0]              macro_raddr;
    logic [     BW-1:0]              wbank;
    logic [     BW-1:0]              rbank;
    logic [     BW-1:0]              rbank_r;
    logic                            read_r;
    logic [COLS*MW-1:0]              wdata_pad;
    logic [  BANKS-1:0][COLS*MW-1:0] rdata_bank;
    logic [  WIDTH-1:0]              hold_r;

    // Address split
    if (ROWS > 1) begin : g_bank
      assign wbank       = BW'(i_waddr >> MAW);
      assign rbank       = BW'(i_raddr >> MAW);
      assign macro_waddr = i_waddr[MAW-1:0];
      assign macro_raddr = i_raddr[MAW-1:0];
    end else begin : g_one_bank
      assign wbank       = '0;
      assign rbank       = '0;
      assign macro_waddr = MAW'(i_waddr);
      assign macro_raddr = MAW'(i_raddr);
    end

    assign wdata_pad = (COLS * MW)'(i_wdata);

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic wen;
      logic ren;
      assign wen = i_we && (wbank == BW'(row));
      assign ren = i_re && (rbank == BW'(row));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MW-1:0] wd;
        logic [MW-1:0] rd;
        assign wd = wdata_pad[col*MW+:MW];
        assign rdata_bank[row][col*MW+:MW] = rd;

        case (KIND)
          0: begin : g_kind
            fakeregfile_32x46 u_macro (
                .wclk     (i_clk),
                .rclk     (i_clk),
                .wen_in   (wen),
                .ren_in   (ren),
                .waddr_in (macro_waddr),
                .raddr_in (macro_raddr),
                .wdata_in (wd),
                .wmask_in ({MW{1'b1}}),
                .rdata_out(rd)
            );
          end
          1: begin : g_kind
            fakeregfile_64x64 u_macro (
                .wclk     (i_clk),
                .rclk     (i_clk),
                .wen_in   (wen),
                .ren_in   (ren),
                .waddr_in (macro_waddr),
                .raddr_in (macro_raddr),
                .wdata_in (wd),
                .wmask_in ({MW{1'b1}}),
                .rdata_out(rd)
            );
          end
          default:
          begin : g_kind
            fakeregfile_128x64 u_macro (
                .wclk     (i_clk),
                .rclk     (i_clk),
                .wen_in   (wen),
                .ren_in   (ren),
                .waddr_in (macro_waddr),
                .raddr_in (macro_raddr),
                .wdata_in (wd),
                .wmask_in ({MW{1'b1}}),
                .rdata_out(rd)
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
        read_r  <= 1'b0;
        rbank_r <= '0;
      end else begin
        read_r <= i_re;
        if (i_re) begin
          rbank_r <= rbank;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      hold_r <= o_rdata;
    end

    assign o_rdata = read_r ? WIDTH'(rdata_bank[rbank_r]) : hold_r;
  end

`ifndef SYNTHESIS
  // Access checks
  a_no_read_during_write :
  assert property (@(posedge i_clk) !((i_we === 1'b1) && (i_re === 1'b1) && (i_waddr == i_raddr)))
  else $error("gnl_ram_1r1w: read and write of address %0d in one cycle", i_raddr);

  a_waddr_range :
  assert property (@(posedge i_clk) (i_we === 1'b1) |-> (32'(i_waddr) < DEPTH))
  else $error("gnl_ram_1r1w: write address %0d beyond depth %0d", i_waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge i_clk) (i_re === 1'b1) && !$isunknown(
      i_raddr
  ) |-> (32'(i_raddr) < DEPTH))
  else $error("gnl_ram_1r1w: read address %0d beyond depth %0d", i_raddr, DEPTH);
`endif

endmodule
