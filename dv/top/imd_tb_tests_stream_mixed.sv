  // STREAM RATE, MIXED LENGTHS
  // Tenants 0 and 1 alternate on flows 3 to 6 with TVALID high in every
  // cycle, in whole-beat segments of 64 to 1,536 bytes until the next one
  // would pass a tenant's floors. The first is 1,536 bytes and the next
  // three are 64, then half are 64 and half are drawn from 80 to 1,536.
  class test_stream_mixed extends test_stream_rate;
    int lengths[$];

    function new(imd_env env);
      super.new(env);
    endfunction

    // Lengths that fit the floors, counted as the send budget counts them
    function void draw();
      int blocks[2] = '{0, 0};
      int pieces[2] = '{0, 0};
      lengths.delete();
      forever begin
        int t = lengths.size() % 2;
        int n = lengths.size() == 0 ? 1536 : lengths.size() < 4 || chance(50) ? 64 : 16 * rand_range(5, 96);
        int b = n / 64 + (n % 64 != 0);
        int p = (n + PieceBytes - 1) / PieceBytes + (n > StateThreshold) + 1;
        if (blocks[t] + b > env.blk_budget[t] || pieces[t] + p > env.piece_budget[t] ||
            lengths.size() / 2 + 1 > env.rec_budget[t])
          break;
        blocks[t] += b;
        pieces[t] += p;
        lengths.push_back(n);
      end
    endfunction

    // Cut cycles of a segment as the interface section gives them
    function int cut_cycles(int n);
      int blocks = n / 64 + (n % 64 != 0);
      int scans = (n + PieceBytes - 1) / PieceBytes;
      int cycles = blocks + 2 + (n > StateThreshold);
      for (int k = 1; k < scans; k++)
        cycles += (8 * k + 8 < blocks ? 8 * k + 8 : blocks) - (8 * k - 1) + 2;
      return cycles;
    endfunction

    // Segment j's cut ends in cycle E(j) = max(L(j) + 1, E(j - 1)) + C(j),
    // with L(j) its last beat and C(j) from cut_cycles. A beat in cycle t is
    // refused while three segments with L <= t - 2 have E >= t.
    function int ready_low_bound();
      longint last_beat[$];
      longint cut_end[$];
      longint t = 0;
      int waits = 0;
      foreach (lengths[j]) begin
        int beats = lengths[j] / 16;
        while (beats > 0) begin
          int held = 0;
          foreach (last_beat[k]) held += (last_beat[k] <= t - 2 && cut_end[k] >= t);
          if (held >= 3) waits++;
          else beats--;
          t++;
        end
        last_beat.push_back(t - 1);
        cut_end.push_back((j > 0 && cut_end[j-1] > t ? cut_end[j-1] : t) + cut_cycles(lengths[j]));
      end
      return waits;
    endfunction

    task mixed_phase();
      int beats = 0;
      int bound;
      longint span;
      real rate;
      real rate_min;
      draw();
      bound = ready_low_bound();
      foreach (lengths[i]) beats += lengths[i] / 16;
      arm(beats);
      foreach (lengths[i]) env.send(env.make(i % 2, 3 + i % 4, 0, 0, lengths[i], Alphabet));
      env.wait_done();
      if (window_missed("stream mixed")) return;

      span = last_take - first_take + 1;
      rate = 16.0 * beats / span;
      rate_min = 16.0 * beats / (beats + bound);
      $display("stream mixed: %0d segments, %0d bytes in %0d cycles, %0.2f bytes per cycle, TREADY low in %0d cycles, bound %0d",
               lengths.size(), 16 * beats, span, rate, ready_low, bound);
      if (valid_low != 0) tb_error($sformatf("stream mixed: TVALID low in %0d cycles of the window", valid_low));
      if (ready_low > bound || rate < rate_min)
        tb_error($sformatf("stream mixed: TREADY low in %0d cycles and %0.2f bytes per cycle, expected at most %0d and at least %0.2f",
                           ready_low, rate, bound, rate_min));
    endtask

    task body();
      open_flows();
      env.wait_done();
      mixed_phase();
      env.idle(20);
      env.check_counters(0);
      env.check_counters(1);
    endtask
  endclass
