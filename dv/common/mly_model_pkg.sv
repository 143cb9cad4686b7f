// DPI-C imports of the reference model
package mly_model_pkg;

  import mly_pkg::*;

  localparam int unsigned MODEL_BUF_BYTES = 65536;

  import "DPI-C" function void mly_dpi_init();
  import "DPI-C" function void mly_dpi_select(input int which);
  import "DPI-C" function void mly_dpi_reset(input int keep_table);
  import "DPI-C" function void mly_dpi_table_init();
  import "DPI-C" function int mly_dpi_set(
    input string name,
    input longint unsigned value
  );
  import "DPI-C" function void mly_dpi_frame(
    input int port,
    input longint unsigned ts,
    input int status,
    input byte unsigned bytes[],
    input int len
  );
  import "DPI-C" function int mly_dpi_next_record(
    input int queue_index,
    output bit [OUT_USER_W-1:0] hdr,
    output byte unsigned payload[]
  );
  import "DPI-C" function int mly_dpi_next_any(
    output int queue_index,
    output bit [OUT_USER_W-1:0] hdr,
    output byte unsigned payload[]
  );
  import "DPI-C" function int mly_dpi_any_waiting();
  import "DPI-C" function int mly_dpi_next_event(output bit [EVENT_W-1:0] event_bits);
  import "DPI-C" function longint unsigned mly_dpi_counter(input int index);
  import "DPI-C" function int mly_dpi_counter_index(input string name);
  import "DPI-C" function string mly_dpi_counter_name(input int index);
  import "DPI-C" function int mly_dpi_error_index(input string name);
  import "DPI-C" function void mly_dpi_command(
    input bit [HOST_W-1:0] beat0,
    input bit [HOST_W-1:0] beat1,
    input bit [HOST_W-1:0] beat2,
    input bit [HOST_W-1:0] beat3,
    input int nbeats
  );
  import "DPI-C" function void mly_dpi_age(input longint unsigned ts);
  import "DPI-C" function void mly_dpi_read_error();
  import "DPI-C" function void mly_dpi_read_error_ports(input int ports);
  import "DPI-C" function void mly_dpi_write_fault(input int ports);
  import "DPI-C" function void mly_dpi_queue_skip(
    input int queue_index,
    input int unsigned bytes
  );
  import "DPI-C" function longint unsigned mly_dpi_queue_skipped(input int queue_index);
  import "DPI-C" function int mly_dpi_gap_seen(input int unsigned flow_id);
  import "DPI-C" function int mly_dpi_bad_full();
  import "DPI-C" function int unsigned mly_dpi_free_blocks();
  import "DPI-C" function int unsigned mly_dpi_last_flow_id();
  import "DPI-C" function void mly_dpi_ho_sweep(input longint unsigned ts);
  import "DPI-C" function int unsigned mly_dpi_ho_occupancy();
  import "DPI-C" function int unsigned mly_dpi_flow_of(
    input byte unsigned bytes[],
    input int len
  );
  import "DPI-C" function int unsigned mly_dpi_write_error(
    input byte unsigned bytes[],
    input int len
  );
  import "DPI-C" function int mly_dpi_set_counts(
    input byte unsigned bytes[],
    input int len,
    input int rdir,
    input int unsigned pkts,
    input longint unsigned payload_bytes
  );
  import "DPI-C" function int mly_dpi_frame_key(
    input byte unsigned bytes[],
    input int len,
    output bit [KEY_W-1:0] key,
    output int unsigned h1,
    output int unsigned h2
  );
  import "DPI-C" function chandle mly_dpi_pcap_open(input string path);
  import "DPI-C" function int mly_dpi_pcap_next(
    input chandle pcap,
    output byte unsigned bytes[],
    output int len,
    output longint unsigned ts
  );
  import "DPI-C" function void mly_dpi_pcap_close(input chandle pcap);
  import "DPI-C" function int mly_dpi_reg(input string name);
  import "DPI-C" function int unsigned mly_dpi_field(input string name);

  function automatic string hdr_string(out_hdr_t hdr);
    return $sformatf(
        "type %0d flow %08h dir %0d offset %0d len %0d ts %0d flags %02h err %0d",
        hdr.rtype,
        hdr.flow_id,
        hdr.dir,
        hdr.offset,
        hdr.len,
        hdr.ts,
        hdr.flags,
        hdr.err
    );
  endfunction

endpackage
