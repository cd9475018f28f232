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
