// Reference model DPI smoke test

module tb_gve_dpi;
  import gve_dpi_pkg::*;

  int residual[1024];
  int coef[1024];
  int level[1024];
  int dcoef[1024];
  int back[1024];
  int scan[256];
  int errors;
  int cbf;
  int length;
  int padded;
  int range;
  int value;
  string yuv_path;
  int fd;

  // Report one check
  function automatic void expect_true(input bit ok, input string what);
    if (ok) begin
      $display("  ok   %s", what);
    end else begin
      $display("  FAIL %s", what);
      errors++;
    end
  endfunction

  initial begin
    errors = 0;
    if (!$value$plusargs("yuv=%s", yuv_path)) yuv_path = "frame.yuv";

    // Exercise the transform path
    $display("transform and quantizer");
    for (int i = 0; i < 64; i++) residual[i] = (i * 37 % 101) - 50;
    gve_dpi_fwd_transform(3, residual, coef);
    cbf = gve_dpi_quant(3, 22, 1, coef, level);
    gve_dpi_dequant(3, 22, level, dcoef);
    gve_dpi_inv_transform(3, dcoef, back);
    value = 0;
    for (int i = 0; i < 64; i++) value += (back[i] - residual[i]) * (back[i] - residual[i]);
    expect_true(cbf == 1, "quantizer reports cbf");
    expect_true(value < 64 * 16, "inverse path returns near the residual");
    gve_dpi_scan(2, scan);
    expect_true(scan[1] == 4 && scan[2] == 1 && scan[15] == 15, "4x4 diagonal scan");

    // Code bins of every kind
    $display("arithmetic coder");
    gve_dpi_cabac_reset();
    expect_true(gve_dpi_cabac_ctx_prob(0) == 77 * 128, "context initialized");
    range = 510;
    for (int i = 0; i < 2000; i++) begin
      if (i % 3 == 0) gve_dpi_cabac_ctx(i % 93, int'(i % 7 == 0));
      else if (i % 3 == 1) gve_dpi_cabac_bypass(1);
      else gve_dpi_cabac_term(0);
      value = gve_dpi_cabac_range();
      if (value < 256 || value > 510) range = value;
    end
    gve_dpi_cabac_term(1);
    expect_true(range == 510, "range stays within 256..510");
    expect_true(gve_dpi_cabac_byte_count() > 0 && gve_dpi_cabac_byte(0) >= 0, "bytes emitted");

    // Write a small picture for the slice functions
    $display("slice encoder and decoder");
    fd = $fopen(yuv_path, "wb");
    for (int i = 0; i < 72 * 40 * 3 / 2; i++) $fwrite(fd, "%c", 8'((i * 7 + i / 72 * 3) % 251));
    $fclose(fd);
    expect_true(gve_dpi_picture(72, 40) == 0, "picture size accepted");
    expect_true(gve_dpi_load_source(yuv_path, 0) == 0, "source loaded");
    expect_true(gve_dpi_load_ref(yuv_path, 0) == 0, "reference loaded");
    gve_dpi_recon_clear();
    gve_dpi_cand_clear();
    expect_true(gve_dpi_cand_add(0, 0, 3, 2, -1) == 0, "candidate added");
    length = gve_dpi_encode_slice(0, 27, 0, 6, 5, 0, DECIDE_RESTRICTED);
    padded = gve_dpi_slice_padded();
    expect_true(length > 16 && length == gve_dpi_slice_length() && padded % 8 == 0,
                "I slice encoded");
    expect_true(gve_dpi_slice_byte(0) == 32'h47 && gve_dpi_slice_byte(5) == 5, "slice header");
    expect_true(gve_dpi_slice_range_ok() == 1, "slice range invariant");
    expect_true(gve_dpi_recon_sample(0, 3, 3) >= 0, "recon sample");
    expect_true(gve_dpi_save_recon({yuv_path, ".rec"}) == 0, "recon saved");

    gve_dpi_decode_clear();
    for (int i = 0; i < padded; i++) gve_dpi_decode_push(gve_dpi_slice_byte(i));
    gve_dpi_decode_recon_clear();
    value = gve_dpi_decode_slice();
    $display("  decoder message: '%s'", gve_dpi_decode_error());
    expect_true(value == length, "decoder finds the slice length");
    expect_true(gve_dpi_decode_matches_recon() == 1, "decoder matches the encoder recon");
    expect_true(gve_dpi_decode_sample(2, 35, 19) == gve_dpi_recon_sample(2, 35, 19),
                "decoded sample");

    // Code a P slice against the I recon
    gve_dpi_ref_from_recon();
    gve_dpi_recon_clear();
    length = gve_dpi_encode_slice(1, 32, 0, 6, 6, 1, DECIDE_FULL);
    padded = gve_dpi_slice_padded();
    gve_dpi_decode_clear();
    for (int i = 0; i < padded; i++) gve_dpi_decode_push(gve_dpi_slice_byte(i));
    gve_dpi_decode_recon_clear();
    value = gve_dpi_decode_slice();
    if (value < 0) $display("  decoder: %s", gve_dpi_decode_error());
    expect_true(value == length && gve_dpi_decode_matches_recon() == 1,
                "P slice decodes to the encoder recon");

    if (errors == 0) $display("tb_gve_dpi: PASS");
    else $display("tb_gve_dpi: FAIL, %0d errors", errors);
    if (errors != 0) $fatal(1, "DPI test failed");
    $finish;
  end

endmodule
