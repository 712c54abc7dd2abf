// Test controls of the SRAM and register-file models, indexed by the number each instance takes at time 0.
package bt_sram_inject_pkg;

  // Units linted without these models leave the whole package unused.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  localparam int MAX_INSTANCES = 512;
  localparam int MAX_WIDTH = 1024;
  localparam int NUMBER_W = $clog2(MAX_INSTANCES);

  typedef logic [MAX_WIDTH-1:0] row_mask_t;

  // REGISTRY
  // Each model instance registers its hierarchical name in an initial block, so a testbench
  // finds the RAM behind a wrapper by a part of that name.
  /* verilator lint_off PROCASSINIT */
  int unsigned instances = 0;
  string instance_path[MAX_INSTANCES];
  int unsigned instance_depth[MAX_INSTANCES];
  int unsigned instance_width[MAX_INSTANCES];

  // CONTROLS
  // Every control starts cleared. The models look at the rest only while armed is set.
  bit armed = 0;
  bit flip_row_request[MAX_INSTANCES] = '{default: 0};
  int unsigned flip_row_index[MAX_INSTANCES] = '{default: 0};
  row_mask_t flip_row_mask[MAX_INSTANCES] = '{default: 0};
  row_mask_t flip_read_mask[MAX_INSTANCES] = '{default: 0};  // applied to the next read only
  bit peek_request[MAX_INSTANCES] = '{default: 0};
  int unsigned peek_index[MAX_INSTANCES] = '{default: 0};
  row_mask_t peek_data[MAX_INSTANCES] = '{default: 0};  // the row, filled in at the next edge

  // ACCESS COUNTERS
  // Every enabled read and write of the array, counted by the model whether or not armed is set.
  longint reads_done[MAX_INSTANCES] = '{default: 0};
  longint writes_done[MAX_INSTANCES] = '{default: 0};
  /* verilator lint_on PROCASSINIT */

  function automatic int register_instance(input string path, input int unsigned depth,
                                           input int unsigned width);
    int number;
    if (instances >= MAX_INSTANCES)
      $fatal(1, "bt_sram_inject_pkg: more than %0d RAMs", MAX_INSTANCES);
    if (width > MAX_WIDTH)
      $fatal(1, "bt_sram_inject_pkg: %s is wider than %0d bits", path, MAX_WIDTH);
    number = int'(instances);
    instance_path[number] = path;
    instance_depth[number] = depth;
    instance_width[number] = width;
    instances++;
    return number;
  endfunction

  function automatic bit path_contains(input string path, input string part);
    if (part.len() > path.len()) return 0;
    for (int i = 0; i + part.len() <= path.len(); i++) begin
      if (path.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // The instance whose name contains every given part, for example "g_bank[2]." and
  // ".u_arrays.g_tag[5].". Zero or several hits end the test.
  function automatic int find(input string part, input string other = "");
    int found;
    int hits;
    found = -1;
    hits  = 0;
    for (int i = 0; i < int'(instances); i++) begin
      if (path_contains(
              instance_path[i], part
          ) && (other.len() == 0 || path_contains(
              instance_path[i], other
          ))) begin
        found = i;
        hits++;
      end
    end
    if (hits != 1) begin
      $fatal(1, "bt_sram_inject_pkg: %0d RAMs match \"%s\" \"%s\"", hits, part, other);
    end
    return found;
  endfunction

  function automatic void clear_all();
    armed = 0;
    for (int i = 0; i < MAX_INSTANCES; i++) begin
      flip_row_request[i] = 1'b0;
      flip_row_index[i] = 0;
      flip_row_mask[i] = '0;
      flip_read_mask[i] = '0;
      peek_request[i] = 1'b0;
      peek_index[i] = 0;
      peek_data[i] = '0;
    end
  endfunction

  // The model applies a stored flip at its next clock edge.
  function automatic void flip_stored(input int ram, input int unsigned row, input row_mask_t mask);
    if (row >= instance_depth[ram]) begin
      $fatal(1, "bt_sram_inject_pkg: row %0d beyond the %0d rows of %s", row, instance_depth[ram],
             instance_path[ram]);
    end
    flip_row_request[ram] = 1'b1;
    flip_row_index[ram] = row;
    flip_row_mask[ram] = mask;
    armed = 1;
  endfunction

  function automatic void flip_next_read(input int ram, input row_mask_t mask);
    flip_read_mask[ram] = mask;
    armed = 1;
  endfunction

  // The model copies the row into peek_data at its next clock edge.
  function automatic void peek(input int ram, input int unsigned row);
    if (row >= instance_depth[ram]) begin
      $fatal(1, "bt_sram_inject_pkg: row %0d beyond the %0d rows of %s", row, instance_depth[ram],
             instance_path[ram]);
    end
    peek_index[ram] = row;
    peek_request[ram] = 1'b1;
    armed = 1;
  endfunction

  function automatic bit pending(input int ram);
    return flip_row_request[ram] || flip_read_mask[ram] != '0 || peek_request[ram];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
