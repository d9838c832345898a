// STATUS read in every cycle across start-up, realigns, lane enables, slips, stretches and skips
class wv_test_status_sweep extends wv_align_test;

  longint setups[$];
  bit [31:0] values[$];

  function new();
    super.new("status_sweep");
  endfunction

  // back-to-back reads, so every other cycle; the second pass takes the cycles in between
  task sweep(int cycles, bit odd);
    longint stop = env.now() + cycles;
    if (odd) env.wait_cycles(1);
    while (env.now() < stop) begin
      wv_apb_result_t result;
      bit [31:0] value;
      env.apb.read(env.address("STATUS"), value, result);
      setups.push_back(result.setup);
      values.push_back(value);
    end
  endtask

  // every read against the model, once the model has passed it
  task judge(string when);
    int checked = 0;
    int epochs = 0;
    env.wait_cycles(WORDS + 4);
    foreach (setups[i]) begin
      bit [1:0] state;
      bit [7:0] in_sync;
      bit known;
      bit pending = env.model.pending_at(setups[i], known);
      int epoch = env.model.epoch_at(setups[i] - 1);
      if (known && epoch != UNKNOWN) begin
        epochs++;
        check(
            values[i][24] == pending && values[i][23:16] == 8'(epoch) &&
                values[i][25] == (epoch > 0),
            $sformatf(
            "%s: STATUS %08h in cycle %0d, expected epoch %0d, pending %0d",
            when,
            values[i],
            setups[i],
            epoch,
            pending
            ));
      end
      if (!env.align.status_at(setups[i], state, in_sync)) continue;
      checked++;
      check(values[i][1:0] == state && values[i][15:8] == in_sync, $sformatf(
            "%s: STATUS %08h in cycle %0d, expected state %0d, in sync %08b",
            when,
            values[i],
            setups[i],
            state,
            in_sync
            ));
    end
    note($sformatf(
         "%s: %0d of %0d STATUS reads judged, %0d of them with a known epoch",
         when,
         checked,
         setups.size(),
         epochs
         ));
    check(checked > setups.size() / 2, $sformatf(
          "%s: %0d of %0d reads judged", when, checked, setups.size()));
    setups.delete();
    values.delete();
  endtask

  task realign_at(longint access);
    wv_apb_result_t result;
    env.wait_until(access - 1);
    env.apb.write(env.address("CTRL"), {23'h0, 1'b1, env.model.lane_enable_at(access)}, result);
  endtask

  virtual task body();
    int skews[LANES];
    wv_stim stims[$];
    wv_stim stim;

    int latest = 0;
    foreach (skews[k]) begin
      skews[k] = env.rng.range(0, 6);
      if (skews[k] > skews[latest]) latest = k;
    end
    for (int odd = 0; odd < 2; odd++) begin
      int lane = env.rng.range(0, LANES - 1);
      string pass = odd ? "odd cycles" : "even cycles";
      begin_run(skews);

      // start-up: idle, collect, run and the joins
      env.start_traffic(16'(env.rng.below(65536)));
      fork
        sweep(16 * 7, odd);
      join
      judge({pass, ", start-up"});

      // a realign in a row read, then start-up again
      stim = new();
      env.queue(stim);
      env.wait_sent(stim);
      realign_at(stim.slot.t_cycle - env.rng.range(0, 14));
      sweep(16 * 6, odd);
      judge({pass, ", realign"});
      env.wait_cycles(16 * 2);

      // a lane disabled and enabled again, and a slip
      env.write_reg("CTRL", 32'hFF & ~(32'h1 << lane));
      sweep(16 * 3, odd);
      env.write_reg("CTRL", 32'hFF);
      sweep(16 * 3, odd);
      stims.delete();
      for (int i = 0; i < 4; i++) stims.push_back(stim_with(i == 1 ? lane : -1, offset_fault(3)));
      foreach (stims[i]) env.queue(stims[i]);
      sweep(16 * 6, odd);
      judge({pass, ", lane enable and slip"});

      // commits at every phase of a tick, each followed by reads to its copy and after
      for (int i = 0; i < 8; i++) begin
        wv_apb_result_t result;
        env.wait_cycles(env.rng.range(0, 15));
        env.commit(result);
        sweep(24, odd);
      end
      judge({pass, ", commits"});

      // a lane falls behind and stretches the read point at the next decision
      stims.delete();
      clear_statistics();
      for (int i = 0; i < 22; i++) stims.push_back(stim_with(i == 1 ? latest : -1, delay_fault(2)));
      foreach (stims[i]) env.queue(stims[i]);
      sweep(16 * 24, odd);
      judge({pass, ", stretch"});
      expect_model(env.align.stretches == 1, "one stretch");
      end_run();
    end
  endtask

endclass

initial begin
  static wv_test_status_sweep test = new();
  tests.push_back(test);
end
