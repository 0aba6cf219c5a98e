// SPAD array model, drawing the hits of every shot of a line
package clm_tb_spad_pkg;
  import clm_pkg::*;
  import clm_tb_cfg_pkg::*;

  localparam int OFFSET_BITS = 15;
  localparam int SPAD_BITS = 5;

  function automatic int pack_hit(int chan, int spad, int offset);
    return (chan << (SPAD_BITS + OFFSET_BITS)) | (spad << OFFSET_BITS) | offset;
  endfunction

  function automatic int hit_chan(int hit);
    return hit >> (SPAD_BITS + OFFSET_BITS);
  endfunction

  function automatic int hit_spad(int hit);
    return (hit >> OFFSET_BITS) & ((1 << SPAD_BITS) - 1);
  endfunction

  function automatic int hit_offset(int hit);
    return hit & ((1 << OFFSET_BITS) - 1);
  endfunction

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
  endfunction

  function automatic int poisson(real mean);
    real limit;
    real product;
    int  count;
    if (mean <= 0.0) return 0;
    if (mean > 40.0) return clamp(int'(mean + $sqrt(mean) * gauss()), 0, 1 << 20);
    limit   = $exp(-mean);
    product = uniform();
    count   = 0;
    while (product > limit) begin
      product = product * uniform();
      count++;
    end
    return count;
  endfunction

  function automatic real log_uniform(real low, real high);
    return low * $exp($ln(high / low) * uniform());
  endfunction

  // Ambient per SPAD and fine bin in full sunlight
  localparam real SUNLIGHT = 0.25;

  // What one channel sees, per shot
  class clm_tb_scene;
    real ambient = 0.0;
    real return_pos[$];
    real return_sigma[$];
    real return_photons[$];
    int dead_bins = 0;
    real crosstalk = 0.0;
    real afterpulse = 0.0;
    int afterpulse_min = 20;
    int afterpulse_max = 200;
    // Fixed hits on every shot of the listed kind, packed as spad and offset
    int fixed_coarse[$];
    int fixed_fine[$];
    // Fixed hits on the first fine shot of a line only
    int fixed_first_fine[$];
    // Fixed hits on one fine shot of a line, counted from 1
    int fixed_shot[$];
    int fixed_shot_hit[$];
    int fine_shot = 0;
    bit solid = 0;
    // Hot SPADs see hot_rate on top of the ambient
    int hot[$];
    real hot_rate = 0.0;

    function void add_return(real pos, real sigma, real photons);
      return_pos.push_back(pos);
      return_sigma.push_back(sigma);
      return_photons.push_back(photons);
    endfunction

    // Returns anywhere in the gate, ambient from dark to full sunlight
    function void draw_random(int t0, int max_returns);
      return_pos.delete();
      return_sigma.delete();
      return_photons.delete();
      fixed_coarse.delete();
      fixed_fine.delete();
      hot.delete();
      fixed_first_fine.delete();
      fixed_shot.delete();
      fixed_shot_hit.delete();
      solid = 0;
      case ($urandom_range(
          0, 9
      ))
        0: ambient = 0.0;
        1: ambient = SUNLIGHT;
        default: ambient = log_uniform(1.0e-6, SUNLIGHT);
      endcase
      dead_bins = $urandom_range(1, 16);
      crosstalk = $urandom_range(0, 1) ? 0.1 * uniform() : 0.0;
      afterpulse = $urandom_range(0, 1) ? 0.05 * uniform() : 0.0;
      afterpulse_min = $urandom_range(1, 100);
      afterpulse_max = afterpulse_min + $urandom_range(0, 300);
      repeat ($urandom_range(
          0, max_returns
      )) begin
        int  gate;
        real sigma;
        case ($urandom_range(
            0, 5
        ))
          0: gate = $urandom_range(0, 3);
          1: gate = GATE_BINS - 1 - $urandom_range(0, 3);
          default: gate = $urandom_range(0, GATE_BINS - 1);
        endcase
        sigma = $urandom_range(0, 3) == 0 ? log_uniform(3.0, 24.0) : log_uniform(0.3, 3.0);
        add_return(real'(t0 + gate), sigma, log_uniform(0.3, 40.0));
      end
    endfunction

    // Mean hits of one shot, for the run-time budget
    function real mean_hits();
      real rate;
      rate = ambient / (1.0 + ambient * (dead_bins - 1));
      mean_hits = SPADS * (GATE_BINS + 32) * rate;
      rate = (ambient + hot_rate) / (1.0 + (ambient + hot_rate) * (dead_bins - 1));
      mean_hits += hot.size() * (GATE_BINS + 32) * rate;
      foreach (return_photons[r]) mean_hits += return_photons[r];
    endfunction

    function real spad_rate(int s);
      spad_rate = ambient;
      foreach (hot[i]) if (hot[i] == s) spad_rate = ambient + hot_rate;
      if (spad_rate > 1.0) spad_rate = 1.0;
    endfunction
  endclass

  // Every row of SiPMs has a scene per channel, p = row * NUM_CH + channel
  class clm_tb_spad_model;
    clm_tb_scene scene[PIXELS];

    // Hits of each draw kept in order, so that a line can be driven again
    // with other settings and exactly the same hits
    bit tape_record = 0;
    bit tape_replay = 0;
    int tape_hits[$];
    int tape_count[$];
    int tape_next = 0;
    int tape_hit_next = 0;
    int tape_overrun = 0;

    function new();
      foreach (scene[p]) scene[p] = new();
    endfunction

    function void tape_start();
      tape_hits.delete();
      tape_count.delete();
      tape_record = 1;
      tape_replay = 0;
    endfunction

    function void tape_rewind();
      tape_record = 0;
      tape_replay = 1;
      tape_next = 0;
      tape_hit_next = 0;
    endfunction

    function void tape_stop();
      tape_record = 0;
      tape_replay = 0;
    endfunction

    // Every draw of the tape was replayed
    function bit tape_done();
      return tape_next == tape_count.size() && tape_overrun == 0;
    endfunction

    function void draw(int pixel, int t0, bit coarse, ref int hits[$]);
      int first;
      if (tape_replay) begin
        if (tape_next < tape_count.size()) begin
          repeat (tape_count[tape_next]) hits.push_back(tape_hits[tape_hit_next++]);
          tape_next++;
          return;
        end
        tape_overrun++;
      end
      first = hits.size();
      draw_fresh(pixel, t0, coarse, hits);
      if (tape_record) begin
        tape_count.push_back(hits.size() - first);
        for (int i = first; i < hits.size(); i++) tape_hits.push_back(hits[i]);
      end
    endfunction

    // Hits of one pixel in one shot, offsets after the laser pulse. The
    // hits carry the channel only, because the row select picks the row.
    function void draw_fresh(int pixel, int t0, bit coarse, ref int hits[$]);
      clm_tb_scene sc;
      int chan;
      int first;
      int last;
      int raw[SPADS][$];
      sc = scene[pixel];
      chan = pixel % NUM_CH;
      first = t0 > 16 ? t0 - 16 : 0;
      last = t0 + GATE_BINS + 16;
      sc.fine_shot = coarse ? 0 : sc.fine_shot + 1;

      if (sc.solid) begin
        for (int s = 0; s < SPADS; s++)
        for (int t = t0; t < t0 + GATE_BINS; t++) hits.push_back(pack_hit(chan, s, t));
        return;
      end

      // Ambient, geometric gaps between counts
      for (int s = 0; s < SPADS; s++) begin
        real rate;
        rate = sc.spad_rate(s);
        if (rate > 0.0) begin
          if (rate >= 1.0) begin
            for (int t = first; t < last; t++) raw[s].push_back(t);
          end else begin
            int  t;
            real step;
            step = $ln(1.0 - rate);
            t = first + int'($floor($ln(uniform()) / step));
            while (t < last) begin
              raw[s].push_back(t);
              t = t + 1 + int'($floor($ln(uniform()) / step));
            end
          end
        end
      end

      // Laser returns
      foreach (sc.return_pos[r]) begin
        int photons;
        photons = poisson(sc.return_photons[r]);
        repeat (photons) begin
          int t;
          t = int'($floor(sc.return_pos[r] + sc.return_sigma[r] * gauss() + 0.5));
          if (t >= 0 && t < last) raw[$urandom_range(0, SPADS-1)].push_back(t);
        end
      end

      for (int i = 0; i < (coarse ? sc.fixed_coarse.size() : sc.fixed_fine.size()); i++) begin
        int fixed;
        fixed = coarse ? sc.fixed_coarse[i] : sc.fixed_fine[i];
        raw[fixed>>OFFSET_BITS].push_back(fixed & ((1 << OFFSET_BITS) - 1));
      end
      foreach (sc.fixed_shot[i]) begin
        int fixed;
        fixed = sc.fixed_shot_hit[i];
        if (!coarse && sc.fixed_shot[i] == sc.fine_shot)
          raw[fixed>>OFFSET_BITS].push_back(fixed & ((1 << OFFSET_BITS) - 1));
      end
      if (!coarse && sc.fine_shot == 1) begin
        foreach (sc.fixed_first_fine[i]) begin
          int fixed;
          fixed = sc.fixed_first_fine[i];
          raw[fixed>>OFFSET_BITS].push_back(fixed & ((1 << OFFSET_BITS) - 1));
        end
      end

      // Crosstalk and afterpulses of the primary counts
      for (int s = 0; s < SPADS; s++) begin
        int primary;
        primary = raw[s].size();
        for (int i = 0; i < primary; i++) begin
          if (sc.crosstalk > 0.0 && uniform() < sc.crosstalk && SPADS > 1) begin
            int neighbour;
            neighbour = (s == 0) ? 1 : (s == SPADS - 1) ? s - 1 : (($urandom & 1) ? s + 1 : s - 1);
            raw[neighbour].push_back(raw[s][i]);
          end
          if (sc.afterpulse > 0.0 && uniform() < sc.afterpulse)
            raw[s].push_back(raw[s][i] + int'($urandom_range(sc.afterpulse_min, sc.afterpulse_max
                             )));
        end
      end

      // Dead time after each kept count
      for (int s = 0; s < SPADS; s++) begin
        int free_at;
        raw[s].sort();
        free_at = -1;
        for (int i = 0; i < raw[s].size(); i++) begin
          int t;
          t = raw[s][i];
          if (t < 0 || t >= last || t < free_at) continue;
          hits.push_back(pack_hit(chan, s, t));
          free_at = t + (sc.dead_bins > 1 ? sc.dead_bins : 1);
        end
      end
    endfunction

    // A target seen by channels first to first + width - 1 of one row at
    // the same gate bin, so at the same range once each pixel's T0 is taken
    // off. Channels outside the array are left out.
    function void add_target(clm_tb_cfg cfg, int row, int first, int width, real gate, real sigma,
                             real photons);
      for (int c = first; c < first + width; c++) begin
        int p;
        if (c < 0 || c >= NUM_CH) continue;
        p = row * NUM_CH + c;
        scene[p].add_return(real'(cfg.t0[p]) + gate, sigma, photons);
      end
    endfunction

    // A retroreflector on pixel (row, chan) at gate bin gate, bright enough
    // to saturate it. Stray light of the same time of flight reaches the
    // channels of the same row up to stray.size() away, at the same range
    // once each pixel's T0 is taken off, those at distance d with
    // stray[d - 1] of its photons.
    function void add_retro(clm_tb_cfg cfg, int row, int chan, real gate, real photons,
                            real stray[$], real sigma = 0.5);
      scene[row*NUM_CH+chan].add_return(real'(cfg.t0[row*NUM_CH+chan]) + gate, sigma, photons);
      foreach (stray[i])
      for (int side = -1; side <= 1; side += 2) begin
        int c;
        c = chan + side * (i + 1);
        if (c >= 0 && c < NUM_CH)
          scene[row*NUM_CH+c].add_return(real'(cfg.t0[row*NUM_CH+c]) + gate, sigma,
                                         photons * stray[i]);
      end
    endfunction

    // The same ambient on every pixel
    function void set_ambient(real ambient, int dead_bins);
      foreach (scene[p]) begin
        scene[p].ambient   = ambient;
        scene[p].dead_bins = dead_bins;
      end
    endfunction

    // COUNT returns of row 0's channels, spaced by more than the peak
    // finder's separation and placed at random in the gate
    function void add_returns(clm_tb_cfg cfg, int count, real photons, real sigma, real ambient);
      for (int c = 0; c < NUM_CH; c++) begin
        clm_tb_scene sc;
        int gate;
        sc = scene[c];
        sc.ambient = ambient;
        sc.dead_bins = 4;
        sc.crosstalk = 0.02;
        sc.afterpulse = 0.01;
        gate = $urandom_range(200, 1500);
        for (int r = 0; r < count; r++) begin
          sc.add_return(real'(cfg.t0[c] + gate) + uniform() * 8.0, sigma, photons);
          gate = gate + 8 * (cfg.min_sep + cfg.boxcar) + $urandom_range(64, 4000 / count);
          if (gate > GATE_BINS - 200) break;
        end
      end
    endfunction
  endclass

endpackage
