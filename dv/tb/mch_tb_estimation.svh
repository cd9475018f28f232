// Estimation checks against the scene's truth, included in the bench module after the tests

  // mean reported noise variance of every listed chain over the bursts received, within nv_check.txt's bounds
  function automatic void check_noise_truth(string directory);
    int fd, lines;
    string line;
    fd = open_vector(directory, "nv_check.txt");
    if (fd == 0) return;
    lines = 0;
    while ($fgets(line, fd) > 0) begin
      int chain, count;
      real low, high, truth, total, mean;
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %f %f %f", chain, low, high, truth) != 4 || chain < 0 || chain >= MCH_CHAINS) begin
        fail($sformatf("vectors: unparsed line in nv_check.txt: %s", line));
        continue;
      end
      lines++;
      count = 0;
      total = 0.0;
      foreach (rpt.received[i]) begin
        logic [255:0] r;
        r = rpt.received[i].data;
        if (rpt_status(r) != MCH_STATUS_OK) continue;
        total += $itor(r[MCH_RPT_NV_LSB + MCH_NV_W * chain +: MCH_NV_W]);
        count++;
      end
      check(count > 0, $sformatf("noise: no received burst for chain %0d", chain));
      if (count == 0) continue;
      mean = total / count;
      $display("figure: chain %0d mean noise variance %0.1f over %0d bursts, truth %0.1f (%0.2f dB)", chain, mean,
               count, truth, 10.0 * $log10(mean / truth));
      check(mean >= low && mean <= high,
            $sformatf("noise: chain %0d mean noise variance %0.1f outside [%0.1f, %0.1f]", chain, mean, low, high));
    end
    $fclose(fd);
    check(lines > 0, "vectors: nv_check.txt lists no chain");
  endfunction

  // meter_check.txt: each line's four meter words of one chain, read once that sample time has passed
  task automatic check_meter(string directory);
    int fd, lines;
    string line;
    fd = open_vector(directory, "meter_check.txt");
    if (fd == 0) return;
    lines = 0;
    while ($fgets(line, fd) > 0) begin
      longint unsigned at;
      int chain;
      logic [31:0] want[4];
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %d %h %h %h %h", at, chain, want[0], want[1], want[2], want[3]) != 6 || chain < 0 ||
          chain >= MCH_CHAINS) begin
        fail($sformatf("vectors: unparsed line in meter_check.txt: %s", line));
        continue;
      end
      while (adc.next_time <= at) @(posedge clk);
      for (int word = 0; word < 4; word++)
        expect_reg(MCH_REG_COND_BASE + MCH_REG_COND_STRIDE * 16'(chain) + 16'(4 * (MCH_COND_PWR_RO + word)), want[word],
                   $sformatf("meter word %0d of chain %0d at sample %0d", word, chain, at));
      lines++;
    end
    $fclose(fd);
    check(lines > 0, "vectors: meter_check.txt lists no read");
    $display("figure: %0d meter reads against the model", lines);
  endtask

  // sticky.txt: IRQ_STATUS and CHAIN_ERR once every report has been accepted
  task automatic check_sticky(string directory);
    int fd, lines;
    string line;
    fd = open_vector(directory, "sticky.txt");
    if (fd == 0) return;
    lines = 0;
    while ($fgets(line, fd) > 0) begin
      logic [31:0] irq_status, chain_err;
      if (!data_line(line)) continue;
      if ($sscanf(line, "%h %h", irq_status, chain_err) != 2) begin
        fail($sformatf("vectors: unparsed line in sticky.txt: %s", line));
        continue;
      end
      expect_reg(MCH_REG_IRQ_STATUS, irq_status, "after the last report");
      expect_reg(MCH_REG_CHAIN_ERR, chain_err, "after the last report");
      check(irq === 1'b0, "irq high with IRQ_ENABLE at its reset value");
      lines++;
    end
    $fclose(fd);
    check(lines == 1, "vectors: sticky.txt holds no line");
  endtask

  // gain_check.txt: a chain's GAIN word (gain, hold, blanking, step count), read once that sample time has passed
  task automatic check_gain_words(string directory);
    int fd, lines;
    string line;
    fd = open_vector(directory, "gain_check.txt");
    if (fd == 0) return;
    lines = 0;
    while ($fgets(line, fd) > 0) begin
      longint unsigned at;
      int chain;
      logic [31:0] want;
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %d %h", at, chain, want) != 3 || chain < 0 || chain >= MCH_CHAINS) begin
        fail($sformatf("vectors: unparsed line in gain_check.txt: %s", line));
        continue;
      end
      while (adc.next_time <= at) @(posedge clk);
      expect_reg(MCH_REG_COND_BASE + MCH_REG_COND_STRIDE * 16'(chain) + 16'(4 * MCH_COND_GAIN_RO), want,
                 $sformatf("GAIN word of chain %0d at sample %0d", chain, at));
      lines++;
    end
    $fclose(fd);
    check(lines > 0, "vectors: gain_check.txt lists no read");
    $display("figure: %0d GAIN word reads against the model", lines);
  endtask

  // Noiseless bursts against the transmitted data (quiet_check.txt, points.txt, bits.txt): every chain's nv at
  // most nv_max, and every data bin decided right. The full build's LLR signs must match the bits. The sync-only
  // build is equalized here, sum(conj(H) Y) / sum(|H|^2) over the burst's chains, scaled by the least-squares fit
  // to the transmitted points of the whole burst, and every point must lie within half the smallest distance.
  function automatic void check_quiet(string directory);
    int fd, bursts, beats, wrong, index;
    string line;
    int unsigned chains_of[int unsigned];
    int unsigned nv_max_of[int unsigned];
    bit used[$];
    real point_re[$], point_im[$], dmin[$];
    int bits[$][8];

    fd = open_vector(directory, "quiet_check.txt");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      int unsigned tag, chains, nv_max;
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %d %d", tag, chains, nv_max) != 3) begin
        fail($sformatf("quiet: unparsed line in quiet_check.txt: %s", line));
        continue;
      end
      chains_of[tag] = chains;
      nv_max_of[tag] = nv_max;
    end
    $fclose(fd);
    check(chains_of.num() > 0, "quiet: quiet_check.txt lists no burst");

    // nv of every listed burst
    bursts = 0;
    foreach (rpt.received[i]) begin
      logic [255:0] r;
      int unsigned tag;
      r = rpt.received[i].data;
      tag = rpt_tag(r);
      if (!chains_of.exists(tag) || rpt_status(r) != MCH_STATUS_OK) continue;
      bursts++;
      for (int c = 0; c < MCH_CHAINS; c++) begin
        int unsigned nv;
        if (!chains_of[tag][c]) continue;
        nv = r[MCH_RPT_NV_LSB + MCH_NV_W * c +: MCH_NV_W];
        check(nv <= nv_max_of[tag], $sformatf("quiet: tag %0d chain %0d nv %0d above %0d in a noiseless burst", tag, c,
                                               nv, nv_max_of[tag]));
      end
    end
    check(bursts == chains_of.num(), $sformatf("quiet: %0d of %0d noiseless bursts reported OK", bursts,
                                               chains_of.num()));

    // transmitted data, one row per output beat
    fd = open_vector(directory, "points.txt");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      int u;
      real re, im, d;
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %f %f %f", u, re, im, d) != 4) begin
        fail($sformatf("quiet: unparsed line in points.txt: %s", line));
        continue;
      end
      used.push_back(u != 0);
      point_re.push_back(re);
      point_im.push_back(im);
      dmin.push_back(d);
    end
    $fclose(fd);
    fd = open_vector(directory, "bits.txt");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      int row[8];
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %d %d %d %d %d %d %d", row[0], row[1], row[2], row[3], row[4], row[5], row[6], row[7]) != 8)
      begin
        fail($sformatf("quiet: unparsed line in bits.txt: %s", line));
        continue;
      end
      bits.push_back(row);
    end
    $fclose(fd);
    check(out.received.size() == used.size() && bits.size() == used.size(),
          $sformatf("quiet: %0d %s beats received, %0d transmitted rows", out.received.size(), OUT_NAME, used.size()));
    if (out.received.size() != used.size() || bits.size() != used.size()) return;

    beats = 0;
    wrong = 0;
    if (FULL) begin
      // a zero LLR decides nothing, so it counts as wrong
      foreach (out.received[i]) begin
        bit beat_wrong;
        beat_wrong = 0;
        for (int b = 0; b < 8; b++) begin
          int llr;
          if (bits[i][b] < 0) continue;
          llr = $signed(out.received[i].data[6 * b +: 6]);
          if ((llr > 0) != (bits[i][b] == 0)) begin
            if (wrong < 10 && !beat_wrong)
              $display("quiet: %s beat %0d bit %0d: LLR %0d, transmitted %0d", OUT_NAME, i, b, llr, bits[i][b]);
            beat_wrong = 1;
          end
        end
        if (used[i]) beats++;
        if (beat_wrong) wrong++;
      end
    end else begin
      index = 0;
      while (index < out.received.size()) begin
        int first, last;
        real z_re[$], z_im[$];
        real fit_re, fit_im, power, scale_re, scale_im, magnitude;
        // one burst: its header, then its data beats up to tlast
        first = index;
        last = index;
        while (last < out.received.size() - 1 && !out.received[last].last) last++;
        index = last + 1;
        fit_re = 0.0;
        fit_im = 0.0;
        power = 0.0;
        for (int i = first; i <= last; i++) begin
          real num_re, num_im, den;
          num_re = 0.0;
          num_im = 0.0;
          den = 0.0;
          for (int c = 0; c < MCH_CHAINS; c++) begin
            real y_re, y_im, h_re, h_im;
            y_re = $itor($signed(out.received[i].data[64 * c +: 16]));
            y_im = $itor($signed(out.received[i].data[64 * c + 16 +: 16]));
            h_re = $itor($signed(out.received[i].data[64 * c + 32 +: 16]));
            h_im = $itor($signed(out.received[i].data[64 * c + 48 +: 16]));
            num_re += h_re * y_re + h_im * y_im;
            num_im += h_re * y_im - h_im * y_re;
            den += h_re * h_re + h_im * h_im;
          end
          z_re.push_back(den > 0.0 ? num_re / den : 0.0);
          z_im.push_back(den > 0.0 ? num_im / den : 0.0);
          if (!used[i]) continue;
          fit_re += z_re[$] * point_re[i] + z_im[$] * point_im[i];
          fit_im += z_im[$] * point_re[i] - z_re[$] * point_im[i];
          power += point_re[i] * point_re[i] + point_im[i] * point_im[i];
        end
        if (power == 0.0) continue;
        // scale = fit / power, and each point is z / scale
        scale_re = fit_re / power;
        scale_im = fit_im / power;
        magnitude = scale_re * scale_re + scale_im * scale_im;
        for (int i = first; i <= last; i++) begin
          real e_re, e_im, x_re, x_im;
          if (!used[i]) continue;
          beats++;
          x_re = (z_re[i - first] * scale_re + z_im[i - first] * scale_im) / magnitude;
          x_im = (z_im[i - first] * scale_re - z_re[i - first] * scale_im) / magnitude;
          e_re = x_re - point_re[i];
          e_im = x_im - point_im[i];
          if (e_re >= dmin[i] / 2 || e_re <= -dmin[i] / 2 || e_im >= dmin[i] / 2 || e_im <= -dmin[i] / 2) begin
            if (wrong < 10)
              $display("quiet: %s beat %0d: equalized (%0.4f, %0.4f), transmitted (%0.4f, %0.4f)", OUT_NAME, i, x_re,
                       x_im, point_re[i], point_im[i]);
            wrong++;
          end
        end
      end
    end
    $display("figure: %0d wrong decisions in %0d data beats of %0d noiseless bursts", wrong, beats, bursts);
    check(beats > 0, "quiet: no data beat to decide");
    check(wrong == 0, $sformatf("quiet: %0d wrong decisions in noiseless bursts", wrong));
  endfunction
