// a realign during a stretch or a skip of the read point, with a commit waiting for the next tick
class wv_test_realign_stretch extends wv_align_test;

  function new();
    super.new("realign_stretch");
  endfunction

  task check_status(string when);
    wv_apb_result_t result;
    bit [31:0] value;
    bit known;
    bit pending;
    int epoch;
    env.apb.read(env.address("STATUS"), value, result);
    pending = env.model.pending_at(result.setup, known);
    epoch   = env.model.epoch_at(result.setup - 1);
    note($sformatf(
         "%s: STATUS %08h in cycle %0d, model epoch %0d, pending %0d (known %0d)",
         when,
         value,
         result.setup,
         epoch,
         pending,
         known
         ));
    if (!known || epoch == UNKNOWN) return;
    check(value[24] == pending && value[23:16] == 8'(epoch), $sformatf(
          "%s: STATUS %08h in cycle %0d, expected epoch %0d, pending %0d",
          when,
          value,
          result.setup,
          epoch,
          pending
          ));
  endtask

  virtual task body();
    for (int round = 0; round < 4; round++) begin
      int skews[LANES];
      int late = env.rng.range(5, 8);
      int lane = env.rng.range(1, LANES - 1);
      bit skip = round >= 2;
      int waited = 0;
      wv_stim stims[$];
      wv_apb_result_t result;
      string when = skip ? $sformatf(
          "round %0d, skip", round
      ) : $sformatf(
          "round %0d, stretch by %0d", round, late
      );

      // a late lane that stretches the read point, or a read-point lane that dies for good
      if (skip) begin
        foreach (skews[k]) skews[k] = env.rng.range(0, 5);
        skews[lane] = 7;
      end else begin
        foreach (skews[k]) skews[k] = env.rng.range(0, 8 - late);
        skews[0] = 8 - late;
        skews[lane] = 8 - late;
      end
      begin_run(skews);
      env.template = new();
      env.template.fill_random(env.rng, 0, 300);
      env.template.set(7, 7, 20000, 2000);
      env.fill = env.FILL_TEMPLATE;
      env.start_traffic(16'(env.rng.below(65536)));
      for (int i = 0; i < 24; i++) begin
        if (skip) stims.push_back(stim_with(i >= 6 ? lane : -1, dead_fault()));
        else stims.push_back(stim_with(i == 5 ? lane : -1, delay_fault(late)));
      end
      foreach (stims[i]) env.queue(stims[i]);

      // the model makes the decision a cycle late, so the commit completes two cycles into the
      // stretch or skip and the realign four cycles into it
      env.apb.write(env.address("COEF_A", 7, 7), {18'h0, 14'(env.rng.range(2000, 6000))}, result);
      while (env.align.stretches == 0 && env.align.skips == 0 && waited < 16 * 40) begin
        env.wait_cycles(1);
        waited++;
      end
      expect_model(skip ? env.align.skips == 1 : env.align.stretches == 1, when);
      env.commit(result);
      env.apb.write(env.address("CTRL"), 32'h0000_01FF, result);

      // out of run from the cycle after the realign, with every lane out of sync
      for (int i = 0; i < 4; i++) begin
        wv_apb_result_t status;
        bit [31:0] value;
        env.apb.read(env.address("STATUS"), value, status);
        check(value[1:0] != 2'd2 && value[15:8] == '0, $sformatf(
              "%s: STATUS %08h in cycle %0d, %0d cycles after a realign in cycle %0d during the move",
              when,
              value,
              status.setup,
              status.setup - result.done,
              result.done
              ));
      end
      check_status({when, ", after the realign"});
      env.wait_cycles(16 * 8);
      check_status({when, ", after the restart"});
      end_run();
    end
  endtask

endclass

initial begin
  static wv_test_realign_stretch test = new();
  tests.push_back(test);
end
