// Top-level testbench: model imports and state shared by the bus models
package tb_pkg;

  // Reference model
  import "DPI-C" function chandle kn_model_index_build(int seed, longint genome_length,
                                                       int sample_shift, int options);
  import "DPI-C" function void kn_model_index_free(chandle index);
  import "DPI-C" function longint kn_model_index_reg(chandle index, int address);
  import "DPI-C" function longint kn_model_index_value(chandle index, int address);
  import "DPI-C" function int kn_model_contig_count(chandle index);
  import "DPI-C" function longint kn_model_contig_start(chandle index, int contig);
  import "DPI-C" function longint kn_model_genome_length(chandle index);
  import "DPI-C" function int kn_model_genome_base(chandle index, longint position);
  import "DPI-C" function int kn_model_text_base(chandle index, longint position);
  import "DPI-C" function int kn_model_contig_set(chandle index, int contig, longint start);
  import "DPI-C" function int kn_model_contig_set_count(chandle index, int count);
  import "DPI-C" function void kn_model_dram_line(chandle index, longint address,
                                                  output bit [511:0] line);
  import "DPI-C" function void kn_model_extend(chandle index, longint k, longint l,
                                               longint s, int symbol, int backward,
                                               output bit [119:0] interval);
  import "DPI-C" function longint kn_model_lf(chandle index, longint row);
  import "DPI-C" function longint kn_model_sa(chandle index, longint row);
  import "DPI-C" function chandle kn_model_batch_make(chandle index, int job,
                                                      int read_count, int seed, int options);
  import "DPI-C" function chandle kn_model_batch_new(chandle index, int job, int read_count);
  import "DPI-C" function void kn_model_batch_free(chandle batch);
  import "DPI-C" function void kn_model_batch_set_length(chandle batch, int read, int length);
  import "DPI-C" function void kn_model_batch_set_byte(chandle batch, int read, int offset,
                                                       int value);
  import "DPI-C" function void kn_model_batch_set_read(chandle batch, int read, string bases);
  import "DPI-C" function void kn_model_batch_params(chandle batch, int min_len, int cap);
  import "DPI-C" function int kn_model_batch_read_count(chandle batch);
  import "DPI-C" function int kn_model_batch_length(chandle batch, int read);
  import "DPI-C" function int kn_model_batch_byte(chandle batch, int read, int offset);
  import "DPI-C" function void kn_model_batch_read_beat(chandle batch, longint offset,
                                                        output bit [255:0] beat);
  import "DPI-C" function void kn_model_batch_length_beat(chandle batch, longint offset,
                                                          output bit [255:0] beat);
  import "DPI-C" function void kn_model_batch_descriptor(chandle batch, longint read_address,
                                                         longint length_address,
                                                         longint result_address,
                                                         int result_size, longint tag,
                                                         output bit [511:0] descriptor);
  import "DPI-C" function int kn_model_expect_status(chandle batch, int read);
  import "DPI-C" function int kn_model_expect_flags(chandle batch, int read);
  import "DPI-C" function void kn_model_expect_summary(chandle batch, int read,
                                                       output bit [127:0] entry);
  import "DPI-C" function void kn_model_expect_summary_written(chandle batch, int read,
                                                               int smems_written,
                                                               int positions_reserved,
                                                               output bit [127:0] entry);
  import "DPI-C" function int kn_model_expect_smem_count(chandle batch, int read);
  import "DPI-C" function int kn_model_expect_record_count(chandle batch, int read);
  import "DPI-C" function int kn_model_expect_steps(chandle batch, int read);
  import "DPI-C" function void kn_model_expect_record(chandle batch, int read, int record,
                                                      output bit [255:0] entry);
  import "DPI-C" function longint kn_model_expect_total_records(chandle batch);
  import "DPI-C" function void kn_model_expect_completion(chandle batch, longint tag,
                                                          int sequence_number,
                                                          int batch_status,
                                                          longint records_written,
                                                          output bit [255:0] entry);

  // Status codes and job types
  localparam int ST_OK = 8'h00;
  localparam int ST_N_IN_PATTERN = 8'h01;
  localparam int ST_LENGTH_ERROR = 8'h02;
  localparam int ST_MEM_ERROR = 8'h03;
  localparam int ST_FORMAT_ERROR = 8'h04;
  localparam int ST_HOST_ERROR = 8'h05;
  localparam int ST_ABORTED = 8'h06;
  localparam int ST_DESC_FAULT = 8'h07;
  localparam int ST_WRITE_ERROR = 8'h08;
  localparam int ST_RING_FAULT = 8'h09;
  localparam int JOB_COUNT = 0;
  localparam int JOB_SMEM = 1;
  localparam int JOB_LOCATE = 2;

  // Batch options of the model
  localparam int READS_LENGTH_ERRORS = 'h01;
  localparam int READS_R4 = 'h02;
  localparam int READS_NO_N = 'h04;
  localparam int READS_REPEATS = 'h08;
  localparam int READS_EXACT = 'h10;

  // Index image that the DRAM models serve
  chandle index;

  // Failures seen by checkers and bus models
  int errors;
  longint cycle;

  // Last cycle with a transfer on a host or DRAM channel
  longint progress_cycle;

  // DRAM behaviour
  bit dram_fixed_latency;
  int dram_latency_min = 200;
  int dram_latency_max = 400;
  int dram_arready_pct = 90;
  int dram_rvalid_pct = 90;
  bit dram_error_line[longint];
  longint dram_reads[4];
  longint dram_error_reads;

  // One port's ARREADY dropped on a share of cycles, and R returns only in the open part
  // of each gate period (all ports in step), so that returns reach a cluster in bursts
  int dram_ar_hold_port = -1;
  int dram_ar_hold_pct;
  int dram_r_gate_period;
  int dram_r_gate_open;
  longint dram_rready_low[4];
  longint dram_ar_held[4];

  // DRAM reads inside [dram_watch_low, dram_watch_high), such as the sample area
  longint dram_watch_low;
  longint dram_watch_high;
  longint dram_watch_reads;

  // Cover counts printed at the end of every test
  longint cover_dram_two_open;
  longint cover_dram_rready_low;
  longint cover_dram_max_open;
  longint cover_host_burst_to_4k;
  longint cover_host_rready_low;
  longint cover_host_bready_low;

  function automatic void fail(string message);
    errors++;
    $display("mismatch at cycle %0d: %s", cycle, message);
    $error("%s", message);
  endfunction

  function automatic void note_progress();
    progress_cycle = cycle;
  endfunction

endpackage
