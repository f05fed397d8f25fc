// DPI-C smoke test of the memory store and the model, run in both simulators
module tb_smo_model_dpi;
  import smo_model_dpi::*;

  int errors;

  task automatic expect_equal(string what, longint seen, longint want);
    if (seen != want) begin
      $display("mismatch: %s is %0d, expected %0d", what, seen, want);
      errors++;
    end
  endtask

  task automatic write_bytes(longint addr, longint value, int count);
    for (int i = 0; i < count; i++) smo_mem_wr8(addr + i, 8'(value >> (8 * i)));
  endtask

  // One detection descriptor at 0x1000 with its UE and group tables
  task automatic write_job(int n_groups, int mode);
    smo_mem_clear();
    write_bytes(64'h1000 + 8'h00, 64'h0010_0000, 8);
    write_bytes(64'h1000 + 8'h08, 64'h0020_0000, 8);
    write_bytes(64'h1000 + 8'h10, 64'h0000_4000, 8);
    write_bytes(64'h1000 + 8'h18, 64'h0000_3000, 8);
    write_bytes(64'h1000 + 8'h20, 64'h0000_2000, 8);
    write_bytes(64'h1000 + 8'h28, 64'h0000_5000, 8);
    write_bytes(64'h1000 + 8'h30, 32'h0006_6A00, 4);
    write_bytes(64'h1000 + 8'h34, 32'hFFFF_FFFF, 4);
    write_bytes(64'h1000 + 8'h38, 16'h0004, 2);
    write_bytes(64'h1000 + 8'h3A, n_groups, 1);
    write_bytes(64'h1000 + 8'h3B, 1, 1);
    write_bytes(64'h1000 + 8'h3C, mode, 1);
    write_bytes(64'h1000 + 8'h3E, 16'h0100, 2);
    write_bytes(64'h2000, 64'h0800_0000, 8);
    write_bytes(64'h2008, 2, 2);
    write_bytes(64'h200A, 1, 1);
    write_bytes(64'h200C, 2, 4);
    write_bytes(64'h3000, 7, 2);
    write_bytes(64'h3002, 2, 2);
    write_bytes(64'h3004, 1, 1);
    write_bytes(64'h3008, 0, 1);
  endtask

  initial begin
    bit [511:0] beat;
    bit [63:0] strobe;
    byte unsigned value;
    int handle, status, detail, llr_bytes, report_count, sinr_bits, erased, beta, fd;
    string image;

    // Memory store
    smo_mem_clear();
    beat = '0;
    for (int i = 0; i < 64; i++) beat[8*i+:8] = 8'(i + 1);
    strobe = 64'h0000_0000_0000_F00F;
    smo_mem_wr_beat(64'hABCD_0000_0040, beat, strobe);
    smo_mem_rd_beat(64'hABCD_0000_0040, beat);
    expect_equal("strobed byte 0", beat[7:0], 1);
    expect_equal("strobed byte 15", beat[127:120], 16);
    expect_equal("unstrobed byte 4", beat[39:32], 0);
    expect_equal("rd8 of byte 12", smo_mem_rd8(64'hABCD_0000_004C), 13);
    smo_mem_wr8(64'hFFFF_FFFF_FFFF, 8'h5A);
    expect_equal("top byte", smo_mem_rd8(64'hFFFF_FFFF_FFFF), 8'h5A);

    if (!$value$plusargs("image=%s", image))
      image = "build/tests/model_dpi/smo_model_dpi_image.txt";
    fd = $fopen(image, "w");
    $fdisplay(fd, "# test image");
    $fdisplay(fd, "0000_0000_2000 0102030405");
    $fdisplay(fd, "3000 AA  # comment");
    $fclose(fd);
    expect_equal("bytes loaded", smo_mem_load(image), 6);
    expect_equal("loaded byte", smo_mem_rd8(64'h2004), 5);
    expect_equal("loaded byte", smo_mem_rd8(64'h3000), 8'hAA);
    expect_equal("missing image", smo_mem_load("no_such_image.txt"), -1);
    expect_equal("bytes dumped", smo_mem_dump({image, ".dump"}, 64'h2001, 70, 0), 70);
    expect_equal("bytes appended", smo_mem_dump({image, ".dump"}, 64'h3000, 1, 1), 1);
    smo_mem_clear();
    expect_equal("dump loaded", smo_mem_load({image, ".dump"}), 71);
    expect_equal("dumped byte", smo_mem_rd8(64'h2004), 5);
    expect_equal("appended byte", smo_mem_rd8(64'h3000), 8'hAA);

    // Rejected jobs
    write_job(0, 0);
    handle = smo_model_job(64'h1000, 0, 0);
    smo_model_cpl(handle, status, detail, llr_bytes, report_count);
    expect_equal("status of a job without groups", status, 1);
    expect_equal("detail of a job without groups", detail, 1);
    expect_equal("detail_ok", smo_model_detail_ok(handle, 1), 1);
    expect_equal("job bytes", smo_model_job_bytes(handle), 0);
    smo_model_retire(handle);

    write_job(1, 1);
    handle = smo_model_job(64'h1000, 0, 0);
    smo_model_cpl(handle, status, detail, llr_bytes, report_count);
    expect_equal("status of a precoding job", status, 5);
    expect_equal("detail of a precoding job", detail, 1);
    smo_model_retire(handle);
    handle = smo_model_job(64'h1000, 0, 1);
    smo_model_cpl(handle, status, detail, llr_bytes, report_count);
    expect_equal("status of a precoding job, precoder build", status, 5);
    expect_equal("detail of a precoding job, precoder build", detail, 1);
    smo_model_retire(handle);

    // One QPSK layer, PRBs 7 and 8, one data symbol, zero data
    write_job(1, 0);
    handle = smo_model_job(64'h1000, 0, 0);
    smo_model_cpl(handle, status, detail, llr_bytes, report_count);
    expect_equal("status", status, 0);
    expect_equal("llr_bytes", llr_bytes, 48);
    expect_equal("report_count", report_count, 1);
    expect_equal("job bytes", smo_model_job_bytes(handle), 64);
    expect_equal("LLR byte expected", smo_model_expect(64'h0800_0000 + 47, value), 1);
    expect_equal("LLR byte value", value, 0);
    expect_equal("byte past the LLRs", smo_model_expect(64'h0800_0000 + 48, value), 0);
    expect_equal("report byte expected", smo_model_expect(64'h5000 + 15, value), 1);
    expect_equal("report prb_count", value, 0);
    expect_equal("report PRB count byte", smo_model_expect(64'h5000 + 12, value), 1);
    expect_equal("report prb_count", value, 2);
    expect_equal("stat of PRB 1", smo_model_stat(handle, 1, 0, sinr_bits, erased), 1);
    expect_equal("stat erased", erased, 0);
    expect_equal("stat of PRB 2", smo_model_stat(handle, 2, 0, sinr_bits, erased), 0);
    expect_equal("beta of PRB 1", smo_model_beta(handle, 1, 0, beta), 1);
    expect_equal("beta without signal", beta, 0);
    expect_equal("beta of PRB 2", smo_model_beta(handle, 2, 0, beta), 0);
    expect_equal("stat of layer 1", smo_model_stat(handle, 0, 1, sinr_bits, erased), 0);
    smo_model_retire(handle);
    expect_equal("retired job", smo_model_expect(64'h0800_0000, value), 0);

    // The same UE transform-precoded, rejected by release 1.0.1 and run by 1.1
    write_job(1, 2);
    write_bytes(64'h200B, 1, 1);
    write_bytes(64'h2010, 64'h0900_0000, 8);
    write_bytes(64'h2018, 256, 4);
    handle = smo_model_job(64'h1000, 0, 0);
    smo_model_cpl(handle, status, detail, llr_bytes, report_count);
    expect_equal("status of a TP job in release 1.0.1", status, 1);
    expect_equal("detail of a TP job in release 1.0.1", detail, 17);
    smo_model_retire(handle);
    smo_model_set_release(1, 1);
    handle = smo_model_job(64'h1000, 0, 0);
    smo_model_cpl(handle, status, detail, llr_bytes, report_count);
    expect_equal("status of a TP job in release 1.1", status, 0);
    expect_equal("llr_bytes of a TP job", llr_bytes, 48);
    expect_equal("scratch byte expected", smo_model_expect(64'h0900_0000 + 95, value), 1);
    expect_equal("padding of the scratch row", smo_model_expect(64'h0900_0000 + 96, value), 0);
    smo_model_retire(handle);
    smo_model_set_release(1, 0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end
endmodule
