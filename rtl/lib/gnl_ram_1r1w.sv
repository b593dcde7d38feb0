// Two-port RAM with one write and one read port on one clock. Read data
// appears the cycle after a read and is held until the next read. Arrays
// above 4,096 bits are tiled from fakeregfile_128x64 when GNL_ASAP7_MACROS is
// defined, and use the behavioural model otherwise.
module gnl_ram_1r1w #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 128,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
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

  if (!USE_MACRO) begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        o_rdata <= mem[i_raddr];
      end
    end
  end else begin : g_macro
    localparam int unsigned MW = 64;
    localparam int unsigned MD = 128;
    localparam int unsigned MAW = 7;
    localparam int unsigned COLS = (WIDTH + MW - 1) / MW;
    localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned BW = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [    MAW-1:0]              macro_waddr;
    logic [    MAW-1:0]              macro_raddr;
    logic [     BW-1:0]              wbank;
    logic [     BW-1:0]              rbank;
    logic [     BW-1:0]              rbank_r;
    logic                            read_r;
    logic [COLS*MW-1:0]              wdata_pad;
    logic [   ROWS-1:0][COLS*MW-1:0] rdata_bank;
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
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .rclk     (i_clk),
            .wen_in   (wen),
            .ren_in   (ren),
            .waddr_in (macro_waddr),
            .raddr_in (macro_raddr),
            .wdata_in (wdata_pad[col*MW+:MW]),
            .wmask_in ({MW{1'b1}}),
            .rdata_out(rdata_bank[row][col*MW+:MW])
        );
      end
    end

    // Bank select and read hold
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
      if (i_re) begin
        rbank_r <= rbank;
      end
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
  assert property (@(posedge i_clk) (i_re === 1'b1) && !$isunknown(i_raddr) |-> (32'(i_raddr) < DEPTH))
  else $error("gnl_ram_1r1w: read address %0d beyond depth %0d", i_raddr, DEPTH);
`endif

endmodule
