module tb #(
    parameter int unsigned TRACK_WAIT = 8
);
  import wv_pf_pkg::*;
  import wv_pf_core_tb_pkg::*;

  logic clk;
  logic rst_n;
  object_t [NUM_OBJECTS-1:0] front_core_objects;
  pass_track_t front_core_track_r1;
  vertex_t front_core_vertex;
  pass_cfg_t front_core_cfg;
  charged_out_t core_framer_charged_r7;
  logic core_ctrl_fake_r6;
  logic core_final_handoff_r22;
  object_t [NUM_OBJECTS-1:0] core_final_objects_r22;
  logic [NUM_OBJECTS-1:0][LINKED_W-1:0] core_final_linked_r22;
  logic [NUM_OBJECTS-1:0][ALPHA_W-1:0] core_final_alpha_r22;
  pass_cfg_t core_final_cfg_r22;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  wv_pf_pass_core dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .front_core_objects    (front_core_objects),
      .front_core_track_r1   (front_core_track_r1),
      .front_core_vertex     (front_core_vertex),
      .front_core_cfg        (front_core_cfg),
      .core_framer_charged_r7(core_framer_charged_r7),
      .core_ctrl_fake_r6     (core_ctrl_fake_r6),
      .core_final_handoff_r22(core_final_handoff_r22),
      .core_final_objects_r22(core_final_objects_r22),
      .core_final_linked_r22 (core_final_linked_r22),
      .core_final_alpha_r22  (core_final_alpha_r22),
      .core_final_cfg_r22    (core_final_cfg_r22)
  );

  // one cycle a falling edge: check the outputs of the cycle, then drive its inputs
  initial begin
    wv_pf_core_env env;
    string test_name;
    int unsigned seed;
    bit planned;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env = new(seed);
    if (!$value$plusargs("vectors=%s", env.vector_dir)) env.vector_dir = "build/vectors";
    $display("pass core bench: test %s, seed %0d, track wait %0d", test_name, seed, TRACK_WAIT);

    rst_n = 1'b0;
    front_core_track_r1 = '0;
    front_core_objects = '0;
    front_core_vertex = '0;
    front_core_cfg = '0;
    planned = env.plan_test(test_name);
    if (planned) begin
      env.build_schedule();
      $display("%0d passes in %0d cycles", env.passes.size(), env.end_cycle);
      for (longint n = 0; n <= env.end_cycle; n++) begin
        @(negedge clk);
        if (n > 0) begin
          env.check_cycle(n, core_framer_charged_r7, core_ctrl_fake_r6, core_final_handoff_r22,
                          core_final_objects_r22, core_final_linked_r22, core_final_alpha_r22,
                          core_final_cfg_r22);
        end
        env.inputs_at(n, rst_n, front_core_track_r1, front_core_objects, front_core_vertex,
                      front_core_cfg);
      end
      env.check_test(test_name);
    end

    $display("%0d checks, %0d errors", env.checks, env.errors);
    if (env.errors == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
