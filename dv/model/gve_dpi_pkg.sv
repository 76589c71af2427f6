// Reference model DPI imports

package gve_dpi_pkg;

  // Transform and quantizer
  import "DPI-C" function void gve_dpi_fwd_transform(
    input int log2n,
    input int residual[1024],
    output int coef[1024]
  );
  import "DPI-C" function int gve_dpi_quant(
    input  int log2n,
    input  int qp,
    input  int intra,
    input  int coef [1024],
    output int level[1024]
  );
  import "DPI-C" function void gve_dpi_dequant(
    input  int log2n,
    input  int qp,
    input  int level[1024],
    output int dcoef[1024]
  );
  import "DPI-C" function void gve_dpi_inv_transform(
    input int log2n,
    input int dcoef[1024],
    output int residual[1024]
  );
  import "DPI-C" function void gve_dpi_scan(
    input  int coded_log2,
    output int scan_to_raster[256]
  );

  // Arithmetic coder
  import "DPI-C" function void gve_dpi_cabac_reset();
  import "DPI-C" function void gve_dpi_cabac_ctx(
    input int ctx,
    input int bin
  );
  import "DPI-C" function void gve_dpi_cabac_bypass(input int bin);
  import "DPI-C" function void gve_dpi_cabac_term(input int bin);
  import "DPI-C" function int gve_dpi_cabac_range();
  import "DPI-C" function int gve_dpi_cabac_byte_count();
  import "DPI-C" function int gve_dpi_cabac_byte(input int index);
  import "DPI-C" function int gve_dpi_cabac_ctx_prob(input int ctx);

  // Pictures
  import "DPI-C" function int gve_dpi_picture(
    input int width,
    input int height
  );
  import "DPI-C" function int gve_dpi_load_source(
    input string path,
    input int frame_index
  );
  import "DPI-C" function int gve_dpi_load_ref(
    input string path,
    input int frame_index
  );
  import "DPI-C" function void gve_dpi_ref_from_recon();
  import "DPI-C" function void gve_dpi_recon_clear();

  // Inter candidates
  import "DPI-C" function void gve_dpi_cand_clear();
  import "DPI-C" function int gve_dpi_cand_add(
    input int x0,
    input int y0,
    input int log2size,
    input int mvx,
    input int mvy
  );

  // Slice encoder
  import "DPI-C" function int gve_dpi_encode_slice(
    input int frame_type,
    input int qp,
    input int first_ctu,
    input int ctu_count,
    input int tag,
    input int frame_number,
    input int decision
  );
  import "DPI-C" function int gve_dpi_slice_length();
  import "DPI-C" function int gve_dpi_slice_padded();
  import "DPI-C" function int gve_dpi_slice_byte(input int index);
  import "DPI-C" function int gve_dpi_slice_range_ok();
  import "DPI-C" function int gve_dpi_recon_sample(
    input int plane,
    input int x,
    input int y
  );
  import "DPI-C" function int gve_dpi_save_recon(input string path);

  // Slice decoder
  import "DPI-C" function void gve_dpi_decode_clear();
  import "DPI-C" function void gve_dpi_decode_push(input int byte_value);
  import "DPI-C" function void gve_dpi_decode_recon_clear();
  import "DPI-C" function int gve_dpi_decode_slice();
  import "DPI-C" function string gve_dpi_decode_error();
  import "DPI-C" function int gve_dpi_decode_sample(
    input int plane,
    input int x,
    input int y
  );
  import "DPI-C" function int gve_dpi_decode_matches_recon();

  // Decision modes
  localparam int DECIDE_RESTRICTED = 0;
  localparam int DECIDE_FULL = 1;

endpackage
