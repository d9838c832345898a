package wv_sorter_tb_pkg;
  import wv_pkg::*;

  typedef enum int {
    MODE_RANDOM,
    MODE_TIES,
    MODE_EMPTY,
    MODE_ALL_EQUAL,
    MODE_FULL,
    MODE_ALTERNATE,
    MODE_EXTREMES
  } stream_mode_e;

  // true when a sorts ahead of b: value descending, then lower row, then lower column
  function automatic bit cand_before(cand_t a, cand_t b);
    if (a.value != b.value) return a.value > b.value;
    if (a.row != b.row) return a.row < b.row;
    return a.col < b.col;
  endfunction

  function automatic string cand_text(cand_t c);
    if (!c.valid) return "(empty)";
    return $sformatf(
        "(value %0d row %0d col %0d sat %0b iso %0b f3 %0d)",
        c.value,
        c.row,
        c.col,
        c.sat,
        c.iso,
        c.f3
    );
  endfunction

  class wv_sort_stream #(
      int unsigned LIST_LENGTH = 8,
      int unsigned NUM_INPUTS  = 5,
      int unsigned KEY_W       = 21
  );
    typedef cand_t [NUM_INPUTS-1:0] slots_t;
    typedef cand_t [LIST_LENGTH-1:0] list_t;

    typedef struct {
      bit     valid;
      bit     first;
      bit     last;
      slots_t slots;
    } cycle_t;

    cycle_t items[$];
    list_t expected[$];
    int unsigned ticks_made;
    int unsigned cands_made;
    int unsigned ties_made;
    stream_mode_e mode;

    function new(stream_mode_e mode);
      this.mode = mode;
    endfunction

    function automatic logic [J_W-1:0] draw_value(int unsigned tick_index);
      logic [J_W-1:0] top_value = J_W'((64'd1 << KEY_W) - 1);
      case (mode)
        MODE_TIES: return J_W'($urandom_range(3, 0));
        MODE_ALL_EQUAL: return J_W'(5 % (64'd1 << KEY_W));
        MODE_EXTREMES: begin
          case ($urandom_range(
              3, 0
          ))
            0: return '0;
            1: return top_value;
            2: return top_value - 1'b1;
            default: return J_W'($urandom) & top_value;
          endcase
        end
        MODE_ALTERNATE: begin
          // odd ticks carry only small values, so any entry left over from the tick before shows
          if (tick_index % 2 == 1) return J_W'($urandom_range(1, 0));
          return top_value - J_W'($urandom_range(7, 0));
        end
        default: return J_W'($urandom) & top_value;
      endcase
    endfunction

    function automatic bit draw_present(int unsigned tick_index);
      case (mode)
        MODE_EMPTY: begin
          if (tick_index % 4 == 0) return 1'b0;
          return $urandom_range(9, 0) == 0;
        end
        MODE_ALL_EQUAL, MODE_FULL: return 1'b1;
        MODE_ALTERNATE: begin
          if (tick_index % 2 == 1) return $urandom_range(15, 0) == 0;
          return 1'b1;
        end
        default: return $urandom_range(1, 0) == 1;
      endcase
    endfunction

    // slots carry garbage unless valid, which the sorter must ignore
    function automatic cand_t garbage_slot();
      cand_t slot;
      logic [95:0] bits;
      bits = {$urandom, $urandom, $urandom};
      slot = bits[$bits(cand_t)-1:0];
      slot.valid = 1'b0;
      return slot;
    endfunction

    function automatic void add_idle(int unsigned cycles);
      cycle_t item;
      repeat (cycles) begin
        item.valid = 1'b0;
        item.first = 1'(($urandom_range(3, 0)) == 0);
        item.last  = 1'(($urandom_range(3, 0)) == 0);
        for (int slot = 0; slot < NUM_INPUTS; slot++) item.slots[slot] = garbage_slot();
        items.push_back(item);
      end
    endfunction

    // reference: a plain sort of every candidate of the tick
    function automatic list_t reference_list(cand_t cands[$]);
      list_t list;
      cand_t sorted[$];
      sorted = cands;
      for (int i = 1; i < sorted.size(); i++) begin
        cand_t key = sorted[i];
        int j = i - 1;
        while (j >= 0 && cand_before(
            key, sorted[j]
        )) begin
          sorted[j+1] = sorted[j];
          j--;
        end
        sorted[j+1] = key;
      end
      for (int place = 0; place < LIST_LENGTH; place++) begin
        if (place < sorted.size()) list[place] = sorted[place];
        else list[place] = '0;
      end
      return list;
    endfunction

    // drop what is left of a tick cut short by reset
    function automatic void abort_tick();
      while (items.size() > 0 && !(items[0].valid && items[0].first)) begin
        cycle_t item = items.pop_front();
        if (item.valid && item.last) begin
          void'(expected.pop_front());
          return;
        end
      end
    endfunction

    function automatic void add_tick();
      cand_t cands[$];
      cycle_t item;
      int unsigned values_seen[logic [J_W-1:0]];
      for (int row = CORE_FIRST; row <= CORE_LAST; row++) begin
        item.valid = 1'b1;
        item.first = row == CORE_FIRST;
        item.last  = row == CORE_LAST;
        for (int slot = 0; slot < NUM_INPUTS; slot++) begin
          if (draw_present(ticks_made)) begin
            cand_t cand;
            cand = '0;
            cand.valid = 1'b1;
            cand.value = draw_value(ticks_made);
            cand.row = ROW_W'(row);
            cand.col = COL_W'(CORE_FIRST + 2 * slot + $urandom_range(1, 0));
            cand.sat = 1'($urandom);
            cand.iso = 1'($urandom);
            cand.f3 = G_W'($urandom);
            item.slots[slot] = cand;
            cands.push_back(cand);
            if (values_seen.exists(cand.value)) ties_made++;
            values_seen[cand.value] = 1;
          end else begin
            item.slots[slot] = garbage_slot();
          end
        end
        items.push_back(item);
      end
      expected.push_back(reference_list(cands));
      cands_made += cands.size();
      ticks_made++;
    endfunction
  endclass

endpackage
