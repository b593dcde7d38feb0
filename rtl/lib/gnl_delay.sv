// Fixed delay line, cleared by reset
module gnl_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  if (DEPTH == 0) begin : g_wire
    assign o_q = i_d;
  end else begin : g_line
    logic [DEPTH-1:0][WIDTH-1:0] line_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        line_r <= '0;
      end else begin
        line_r[0] <= i_d;
        for (int unsigned stage = 1; stage < DEPTH; stage++) begin
          line_r[stage] <= line_r[stage-1];
        end
      end
    end

    assign o_q = line_r[DEPTH-1];
  end

endmodule
