// DPI-C imports of the memory store and the reference model
package smo_model_dpi;

  // memory store
  import "DPI-C" function void smo_mem_clear();
  import "DPI-C" function void smo_mem_wr8(
    longint addr,
    byte unsigned v
  );
  import "DPI-C" function byte unsigned smo_mem_rd8(longint addr);
  import "DPI-C" function void smo_mem_rd_beat(
    longint addr,
    output bit [511:0] data
  );
  import "DPI-C" function void smo_mem_wr_beat(
    longint addr,
    input bit [511:0] data,
    input bit [63:0] strb
  );
  import "DPI-C" function int smo_mem_load(string path);
  import "DPI-C" function int smo_mem_dump(
    string path,
    longint addr,
    longint length,
    int append
  );

  // reference model
  import "DPI-C" function int smo_model_job(
    longint desc_addr,
    int desc_index_wrap,
    int precoder_build
  );
  import "DPI-C" function int smo_model_expect(
    longint addr,
    output byte unsigned v
  );
  import "DPI-C" function void smo_model_cpl(
    int handle,
    output int status,
    output int detail,
    output int llr_bytes,
    output int report_count
  );
  import "DPI-C" function int smo_model_job_bytes(int handle);

  // 1 if detail is one the job may report (a DESC_ERROR job may name any rule failing in its step)
  import "DPI-C" function int smo_model_detail_ok(
    int handle,
    int detail
  );
  import "DPI-C" function int smo_model_stat(
    int handle,
    int seq_prb,
    int layer,
    output int sinr_bits,
    output int erased
  );
  import "DPI-C" function int smo_model_beta(
    int handle,
    int seq_prb,
    int layer,
    output int beta
  );
  import "DPI-C" function void smo_model_retire(int handle);

  // release the model follows; 1.0.1 behaviour by default, which rejects job type 2
  import "DPI-C" function void smo_model_set_release(
    int major,
    int minor
  );

  // precoding path, linked in the precoder build only
  import "DPI-C" function void smo_prec_model_install(int on);

endpackage
