// One-port RAM. Read data appears the cycle after a read and is held until
// the next read. Arrays above 4,096 bits are tiled from ASAP7 macros when
// GNL_ASAP7_MACROS is defined, and use the behavioural model otherwise.
module gnl_ram_1p #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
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

  if (!USE_MACRO) begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem[i_addr];
        end
      end
    end
  end else begin : g_macro
    // Macro choice: wide words go to the 256-bit macros, deep narrow arrays to
    // the 2048x39 macro, and the rest to 256x32.
    localparam int unsigned MACRO_KIND = (WIDTH > 64) ? ((DEPTH <= 64) ? 0 : 1) :
                                         (DEPTH > 256) ? 2 : 3;
    localparam int unsigned MW = (MACRO_KIND <= 1) ? 256 : (MACRO_KIND == 2) ? 39 : 32;
    localparam int unsigned MD = (MACRO_KIND == 0) ? 64 : (MACRO_KIND == 2) ? 2048 : 256;
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned COLS = (WIDTH + MW - 1) / MW;
    localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned BW = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [    MAW-1:0]              macro_addr;
    logic [     BW-1:0]              bank;
    logic [     BW-1:0]              bank_r;
    logic                            read_r;
    logic [COLS*MW-1:0]              wdata_pad;
    logic [   ROWS-1:0][COLS*MW-1:0] rdata_bank;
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
        if (MACRO_KIND == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MW+:MW]),
              .rd_out (rdata_bank[row][col*MW+:MW])
          );
        end else if (MACRO_KIND == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MW+:MW]),
              .rd_out (rdata_bank[row][col*MW+:MW])
          );
        end else if (MACRO_KIND == 2) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MW+:MW]),
              .rd_out (rdata_bank[row][col*MW+:MW])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MW+:MW]),
              .rd_out (rdata_bank[row][col*MW+:MW])
          );
        end
      end
    end

    // Bank select and read hold. The macros also drive their output after a
    // write, so the wrapper keeps the last read word itself.
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        bank_r <= bank;
      end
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
