// the global trigger: framing and CRC of every output frame, then the model's comparison
class wv_gt_rx;
  virtual wv_dv_if vif;
  wv_model model;
  wv_frame frame;
  int word;
  longint start;
  int frames;

  // every complete frame with the cycle of its word 0, for tests to look at
  wv_frame received_frames[$];
  longint received_starts[$];

  function new(virtual wv_dv_if vif, wv_model model);
    this.vif = vif;
    this.model = model;
    word = -1;
  endfunction

  function void abort();
    word = -1;
  endfunction

  function void sample (longint now);
    if (vif.rst_n !== 1'b1) begin
      word = -1;
      return;
    end
    if (vif.tx_valid === 1'b1) begin
      bit [3:0] index = vif.tx_data[63:60];
      model.spy.present(wv_spy::SOURCE_TX, now, !$isunknown({vif.tx_data, vif.tx_sideband}),
                        vif.tx_data, vif.tx_sideband, word < 0 && index == 0);
      if (word < 0) begin
        if (index != 0) begin
          check(0, $sformatf("tx word with index %0d outside a frame in cycle %0d", index, now));
          return;
        end
        frame = new();
        word  = 0;
        start = now;
        model.frame_starts.push_back(now);
      end else begin
        check(index == 4'(word), $sformatf(
              "tx word %0d of the frame from cycle %0d has index %0d", word, start, index));
      end
      check(!$isunknown(vif.tx_data) && !$isunknown(vif.tx_sideband), $sformatf(
            "tx word %0d in cycle %0d is not fully known", word, now));
      frame.data[word] = vif.tx_data;
      frame.sideband[word] = vif.tx_sideband;
      word++;
      if (word == WORDS) begin
        word = -1;
        frames++;
        check(frame.crc_ok(), $sformatf(
              "output frame from cycle %0d: CRC %08h, computed %08h",
              start,
              frame.crc_field(),
              frame.compute_crc()
              ));
        received_frames.push_back(frame);
        received_starts.push_back(start);
        model.frame_received(frame, start);
      end
    end else if (vif.tx_valid !== 1'b0) begin
      check(0, $sformatf("tx_valid unknown in cycle %0d", now));
    end else if (word >= 0) begin
      check(0, $sformatf("tx_valid low after %0d words of the frame from cycle %0d", word, start));
      word = -1;
    end
  endfunction
endclass
