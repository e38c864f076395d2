// =============================================================================
// dnb_ue_place_model.svh : placement model hookup of the engine benches
// =============================================================================

// The C placement model keeps its own copy of the layout. Every command or
// operation that reaches placement is applied to it, and the array must then
// hold exactly its rows. The model knows no row errors, so a command or
// operation that ends in a fault leaves the copy out of step until the next
// restart.
localparam int CHAIN_DEPTH = 32;
localparam int PM_PLACED = 0;
localparam int PM_FREE = 0;
localparam int PM_VALID = 2;

import "DPI-C" function void dnb_pm_init(input int banks, input int rows, input int chain_depth);
import "DPI-C" function void dnb_pm_bind(input int bank, input int binding);
import "DPI-C" function void dnb_pm_command();
import "DPI-C" function void dnb_pm_begin(input int binding, input int rule_id, input int version,
                                          input int prio, input int entries);
import "DPI-C" function int dnb_pm_place(input bit [VALUE_W-1:0] value, input bit [VALUE_W-1:0] mask);
import "DPI-C" function int dnb_pm_moves();
import "DPI-C" function void dnb_pm_commit(input int rule_id, input int version);
import "DPI-C" function void dnb_pm_retire(input int rule_id, input int version);
import "DPI-C" function void dnb_pm_swap(input int rule_id, input int new_version);
import "DPI-C" function void dnb_pm_pin(input int rule_id, input int version, input int phase);
import "DPI-C" function void dnb_pm_unpin(input int rule_id, input int version);
import "DPI-C" function int dnb_pm_row(input int row, output int rule_id, output int version);

bit pm_sync = 1'b0;

function automatic void pm_restart();
  dnb_pm_init(BANKS, ROWS, CHAIN_DEPTH);
  for (int b = 0; b < BANKS; b++) dnb_pm_bind(b, int'(hu_bank_bind[2*b+:2]));
  pm_sync = 1'b1;
endfunction

// Placement of a rule's entries opened under a new version
function automatic void pm_begin(rule_t r, bit version, int count);
  int binding = (r.profile == DNB_PROF_IPV6) ? int'(DNB_BIND_IPV6)
              : (r.profile == DNB_PROF_EGRESS) ? int'(DNB_BIND_EGRESS) : int'(DNB_BIND_IPV4);
  dnb_pm_begin(binding, int'(r.rule_id), int'(version), int'(r.prio), count);
endfunction

// The COMMIT or SWAP once every entry is placed, or the RETIRE after a
// NO_SLOT. Returns the status.
function automatic bit [3:0] pm_end(rule_t r, bit version, bit placed, bit swap, output int moves);
  moves = dnb_pm_moves();
  if (!placed) begin
    dnb_pm_retire(int'(r.rule_id), int'(version));
    return DNB_CS_NO_SLOT;
  end
  if (swap) dnb_pm_swap(int'(r.rule_id), int'(version));
  else dnb_pm_commit(int'(r.rule_id), int'(version));
  return DNB_CS_OK;
endfunction

// Every row of the array against the model
task automatic pm_compare(string what);
  for (int row = 0; row < ENTRIES; row++) begin
    int id;
    int version;
    int model_state = dnb_pm_row(row, id, version);
    bit [2:0] st = state_of(row);
    bit differs;
    if (model_state == PM_FREE) differs = (st != DNB_ST_FREE);
    else differs = (st != ((model_state == PM_VALID) ? DNB_ST_VALID : DNB_ST_PENDING))
                || rule_of(row) != 10'(id) || ta_row_version[row] != 1'(version);
    if (differs) begin
      fail($sformatf("%s: row %0d holds state %b rule %0d, the model gives state %0d rule %0d", what, row,
                     st, rule_of(row), model_state, (model_state == PM_FREE) ? -1 : id));
      pm_sync = 1'b0;
      return;
    end
  end
endtask
