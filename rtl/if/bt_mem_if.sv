// Bank to AXI master: line reads by entry, line writes in order per bank.
interface bt_mem_if;
  import bt_pkg::*;

  // READS
  logic                   rd_valid;
  logic                   rd_ready;
  logic [LINE_ADDR_W-1:0] rd_line;
  logic [ RD_ENTRY_W-1:0] rd_entry;

  logic                   fill_valid;  // whole line, never stalled
  logic [ RD_ENTRY_W-1:0] fill_entry;
  logic [     LINE_W-1:0] fill_data;
  logic                   fill_error;

  // WRITES
  logic                   wr_valid;
  logic                   wr_ready;  // the line buffer frees on this handshake
  logic [LINE_ADDR_W-1:0] wr_line;
  logic [     LINE_W-1:0] wr_data;
  logic                   wr_poison;

  logic                   wr_done;  // write responses, in the order the writes were taken
  logic                   wr_error;

  modport bank(
      output rd_valid,
      input rd_ready,
      output rd_line,
      output rd_entry,
      input fill_valid,
      input fill_entry,
      input fill_data,
      input fill_error,
      output wr_valid,
      input wr_ready,
      output wr_line,
      output wr_data,
      output wr_poison,
      input wr_done,
      input wr_error
  );

  modport axi(
      input rd_valid,
      output rd_ready,
      input rd_line,
      input rd_entry,
      output fill_valid,
      output fill_entry,
      output fill_data,
      output fill_error,
      input wr_valid,
      output wr_ready,
      input wr_line,
      input wr_data,
      input wr_poison,
      output wr_done,
      output wr_error
  );

endinterface
