// Clock gate wrapper

module avc_clock_gate #(
    parameter int FLOPS = 0
) (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_en,
    output logic o_gclk
);

  if (FLOPS < 1) begin : g_bad_flops
    $error("FLOPS must give the number of flops on the gated clock");
  end

`ifdef SYNTHESIS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_enable),
      .SE  (i_test_en),
      .GCLK(o_gclk)
  );

`else

  logic enable_latch;

  // Capture the enable while the clock is low
  always_latch begin
    if (!i_clk) begin
      enable_latch = i_enable | i_test_en;
    end
  end

  assign o_gclk = i_clk & enable_latch;

  // Count the flops clocked in this cycle
  int unsigned total_flops;
  int unsigned enabled_flops;

  assign total_flops   = FLOPS;
  assign enabled_flops = (i_enable || i_test_en) ? FLOPS : 0;

`endif

endmodule
