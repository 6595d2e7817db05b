// Equalizer arithmetic testbench

`timescale 1ns / 100ps

module tb_eq_arith;

  import tb_complex_pkg::*;

  localparam int EXP_WIDTH = 10;
  localparam int RECIP_LATENCY = 8;
  localparam int SOLVE_LATENCY = 29;
  localparam int SOLVE_MULS = 7;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string test = "recip";

  always #5 clk = ~clk;

  `include "tb_watchdog.svh"

  // Reciprocal under test
  logic        [         15:0] recip_in_m;
  logic signed [EXP_WIDTH-1:0] recip_in_e;
  logic        [         15:0] recip_out_m;
  logic signed [EXP_WIDTH-1:0] recip_out_e;

  // Every stage of the reciprocal holds an item in every cycle
  snp_eq_recip #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_recip (
      .stage_clk        ({RECIP_LATENCY{clk}}),
      .error_clk        (clk),
      .refine_clk       (clk),
      .mantissa         (recip_in_m),
      .exponent         (recip_in_e),
      .recip_mantissa_s8(recip_out_m),
      .recip_exponent_s8(recip_out_e)
  );

  // Solve under test
  logic signed [15:0] h[4][2];
  logic signed [15:0] y[2][2];
  logic [23:0] noise;
  logic pair_first;
  logic pair_second;
  logic signed [15:0] x_re;
  logic signed [15:0] x_im;
  logic [15:0] sinr_m;
  logic signed [EXP_WIDTH-1:0] sinr_e;
  logic pass_valid;
  logic [SOLVE_LATENCY-1:0] stage_valid_q = '0;
  wire [SOLVE_LATENCY:0] stage_valid = {stage_valid_q, pass_valid};
  wire [SOLVE_LATENCY:1] stage_clk;
  wire [SOLVE_MULS-1:0] mul_clk;

  // Clock each stage of the solve only for its items, as snp_eq does
  always @(posedge clk) stage_valid_q <= stage_valid[SOLVE_LATENCY-1:0];

  snp_eq_clocks #(
      .STAGES(SOLVE_LATENCY),
      .MULS  (SOLVE_MULS)
  ) u_clocks (
      .clk        (clk),
      .test_en    (1'b0),
      .stage_valid(stage_valid),
      .stage_clk  (stage_clk),
      .mul_clk    (mul_clk)
  );

  snp_eq_solve #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_solve (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (1'b0),
      .seq_srst         (1'b0),
      .stage_clk        (stage_clk),
      .mul_clk          (mul_clk),
      .valid_s10        (stage_valid[10]),
      .valid_s11        (stage_valid[11]),
      .valid_s13        (stage_valid[13]),
      .valid_s21        (stage_valid[21]),
      .valid_s24        (stage_valid[24]),
      .pair_first       (pair_first),
      .pair_second      (pair_second),
      .hk0_re           (h[0][0]),
      .hk0_im           (h[0][1]),
      .hk1_re           (h[1][0]),
      .hk1_im           (h[1][1]),
      .ho0_re           (h[2][0]),
      .ho0_im           (h[2][1]),
      .ho1_re           (h[3][0]),
      .ho1_im           (h[3][1]),
      .y0_re            (y[0][0]),
      .y0_im            (y[0][1]),
      .y1_re            (y[1][0]),
      .y1_im            (y[1][1]),
      .noise            (noise),
      .x_re_s29         (x_re),
      .x_im_s29         (x_im),
      .sinr_mantissa_s29(sinr_m),
      .sinr_exponent_s29(sinr_e)
  );

  function automatic real power2(int exponent);
    real value = 1.0;
    for (int step = 0; step < exponent; step++) value = value * 2.0;
    for (int step = 0; step > exponent; step--) value = value / 2.0;
    return value;
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Check every normalized mantissa against exact division
  task automatic run_recip();
    real product;
    real worst = 0.0;
    int exponent_sum;
    int expected_m[$];
    int expected_e[$];
    $display("[recip] every normalized mantissa, relative error bound 2^-13");
    for (int index = 0; index < 32768 + RECIP_LATENCY; index++) begin
      @(negedge clk);
      if (index >= RECIP_LATENCY) begin
        exponent_sum = expected_e.pop_front() + int'(recip_out_e);
        product = real'(expected_m.pop_front()) * real'(recip_out_m) * power2(exponent_sum);
        if (magnitude(product - 1.0) > worst) worst = magnitude(product - 1.0);
        if (magnitude(product - 1.0) > power2(-13)) begin
          fail($sformatf("[recip] mantissa %0d product %f", index - RECIP_LATENCY + 32768, product
               ));
        end
      end
      if (index < 32768) begin
        recip_in_m = 16'(32768 + index);
        recip_in_e = EXP_WIDTH'($urandom_range(0, 80) - 40);
        expected_m.push_back(int'(recip_in_m));
        expected_e.push_back(int'(recip_in_e));
      end
      if (index % 8192 == 0) $display("[recip] %0d mantissas driven", index);
    end
    $display("[recip] worst relative error %e", worst);
  endtask

  // Closed-form MMSE on a flat channel

  // One pass of the solve: layer k against the other layer o
  typedef struct {
    logic signed [15:0] h[4][2];
    logic signed [15:0] y[2][2];
    logic [23:0] noise;
    bit first;
    bit second;
    real want;
  } pass_t;

  task automatic run_flat(bit two_layers, bit mixed, int trials);
    bit pair;
    complex_t hc[2][2];
    complex_t yc[2];
    real v;
    real p0, p1, det;
    complex_t b;
    pass_t passes[$];
    pass_t pass;
    real want_sinr[$];
    real got;
    real worst = 0.0;
    int checked = 0;
    int cycle = 0;
    real amplitude;
    int draw_re;
    int draw_im;
    $display("[flat] %0s layer, %0d channels, SINR within 2^-10",
             mixed ? "one and two" : (two_layers ? "two" : "one"), trials);

    // Draw the channels, one pass per layer
    for (int trial = 0; trial < trials; trial++) begin
      pair = mixed ? 1'($urandom_range(0, 1)) : two_layers;
      amplitude = power2($urandom_range(6, 14));
      for (int layer = 0; layer < 2; layer++) begin
        for (int antenna = 0; antenna < 2; antenna++) begin
          draw_re = $urandom_range(0, 2000);
          draw_im = $urandom_range(0, 2000);
          hc[layer][antenna].re = $rtoi(amplitude * (draw_re - 1000) / 1000.0);
          hc[layer][antenna].im = $rtoi(amplitude * (draw_im - 1000) / 1000.0);
          if (!pair && layer == 1) hc[layer][antenna] = '{0.0, 0.0};
        end
      end
      v = $floor(
          amplitude * amplitude * power2(
              -$urandom_range(0, 10)
          ) * ($urandom_range(
              500, 1000
          ) / 1000.0)
      ) + 1.0;
      if (v > 16777215.0) v = 16777215.0;
      for (int antenna = 0; antenna < 2; antenna++) begin
        yc[antenna] = '{$rtoi(amplitude * 0.7), $rtoi(-amplitude * 0.3)};
      end

      // Closed form: 1 / (v [(H^H H + v I)^-1]_kk) - 1 for layer k
      p0 = hc[0][0].re ** 2 + hc[0][0].im ** 2 + hc[0][1].re ** 2 + hc[0][1].im ** 2;
      p1 = hc[1][0].re ** 2 + hc[1][0].im ** 2 + hc[1][1].re ** 2 + hc[1][1].im ** 2;
      b  = cmul(cconj(hc[0][0]), hc[1][0]);
      b.re += cmul(cconj(hc[0][1]), hc[1][1]).re;
      b.im += cmul(cconj(hc[0][1]), hc[1][1]).im;
      det = (p0 + v) * (p1 + v) - (b.re ** 2 + b.im ** 2);

      for (int layer = 0; layer < (pair ? 2 : 1); layer++) begin
        for (int antenna = 0; antenna < 2; antenna++) begin
          pass.h[antenna][0]   = 16'($rtoi(hc[layer][antenna].re));
          pass.h[antenna][1]   = 16'($rtoi(hc[layer][antenna].im));
          pass.h[2+antenna][0] = 16'($rtoi(hc[1-layer][antenna].re));
          pass.h[2+antenna][1] = 16'($rtoi(hc[1-layer][antenna].im));
          pass.y[antenna][0]   = 16'($rtoi(yc[antenna].re));
          pass.y[antenna][1]   = 16'($rtoi(yc[antenna].im));
        end
        pass.noise  = 24'($rtoi(v));
        pass.first  = pair && layer == 0;
        pass.second = pair && layer == 1;
        pass.want   = 1.0 / (v * ((layer == 0 ? p1 : p0) + v) / det) - 1.0;
        passes.push_back(pass);
      end
    end

    // Drive one pass per cycle and check each SINR after the solve latency
    while (passes.size() > 0 || want_sinr.size() > 0) begin
      @(negedge clk);
      if (cycle >= SOLVE_LATENCY) begin
        real want = want_sinr.pop_front();
        real relative;
        got = real'(sinr_m) * power2(int'(sinr_e));
        relative = magnitude(got - want) / want;
        if (relative > worst) worst = relative;
        if (relative > power2(-10)) begin
          fail($sformatf("[flat] SINR %f, closed form %f", got, want));
        end
        checked++;
      end
      if (passes.size() > 0) begin
        pass        = passes.pop_front();
        h           = pass.h;
        y           = pass.y;
        noise       = pass.noise;
        pair_first  = pass.first;
        pair_second = pass.second;
        pass_valid  = 1'b1;
        want_sinr.push_back(pass.want);
      end else begin
        pair_first  = 1'b0;
        pair_second = 1'b0;
        pass_valid  = 1'b0;
      end
      cycle++;
    end
    $display("[flat] %0d layers checked, worst relative SINR error %e", checked, worst);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("[tb_eq_arith] test %s", test);
    recip_in_m = '0;
    recip_in_e = '0;
    h = '{default: '0};
    y = '{default: '0};
    noise = 24'd1;
    pair_first = 1'b0;
    pair_second = 1'b0;
    pass_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    case (test)
      "recip": run_recip();
      "mrc":   run_flat(1'b0, 1'b0, 2000);
      "mmse":  run_flat(1'b1, 1'b0, 2000);
      "mixed": run_flat(1'b1, 1'b1, 4000);
      default: begin
        $display("ERROR unknown test %s", test);
        errors++;
      end
    endcase
    $display("%s", errors == 0 ? "TEST PASSED" : "TEST FAILED");
    $finish;
  end

endmodule
