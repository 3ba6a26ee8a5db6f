// BROADCAST ROW
// Each job puts its pilots on one set of rows from the first and the last 16 lanes of every
// fold. The dictionary holds an atom matched to the set and, for each of its rows, an atom
// matched to the set without that row. So the whole-set atom wins only while every row of the
// set broadcasts its own element, and a row that broadcasts zero or another set's element
// hands the search to a leave-one-out atom or to another set's atom.
localparam int unsigned RowcastEdgeLanes = 16;  // lanes at each end of the array
localparam int unsigned RowcastSetRows = 32;
localparam real RowcastAmplitude = 0.6;

// fault kinds of the select
localparam int RowcastLaneXor = 0;
localparam int RowcastLaneAdd = 1;
localparam int RowcastGroupRotate = 2;  // lane + 1 inside its group
localparam int RowcastFoldAdd = 3;  // zero past the first or last fold
localparam int RowcastFoldWrap = 4;
localparam int RowcastRowAdd = 5;  // the row of the cycle before or after
localparam int RowcastZero = 6;

typedef struct {
  string name;
  int    kind;
  int    amount;
  int    group_lanes;  // 0 when the select has no groups
  int    group;        // -1 when every group has the fault
} rowcast_fault_t;

int rowcast_set_of[];  // per row, -1 when no set holds it
int unsigned rowcast_set_size[$];
int unsigned rowcast_rows;
logic [31:0] rowcast_pilot[];  // each set's pilots, on that set's rows
int unsigned rowcast_drop_atom[];  // per row, the atom of its set without it
int unsigned rowcast_whole_atom[$];
rowcast_fault_t rowcast_fault_list[$];
bit rowcast_fault_caught[];
int unsigned rowcast_faults_checked;

function int unsigned rowcast_folds();
  return (Cfg.m_max + Cfg.lanes - 1) / Cfg.lanes;
endfunction

function bit rowcast_edge_lane(int unsigned lane);
  return lane < RowcastEdgeLanes || lane + RowcastEdgeLanes >= Cfg.lanes;
endfunction

// ROW SETS
// Two rows share a set only when no select fault of one lane, one group of 8 or 16, one fold
// or one row in time can take one's element to the other.
function bit rowcast_neighbours(int unsigned a, int unsigned b);
  int unsigned lanes;
  int unsigned folds;
  int unsigned lane_gap;
  int unsigned fold_gap;
  int unsigned row_gap;
  int unsigned gaps[3];
  lanes = Cfg.lanes;
  folds = rowcast_folds();
  gaps = '{1, 8, 16};
  lane_gap = (a % lanes + lanes - b % lanes) % lanes;
  fold_gap = (a / lanes + folds - b / lanes) % folds;
  row_gap = a > b ? a - b : b - a;
  foreach (gaps[i]) begin
    if (a / lanes == b / lanes && (lane_gap == gaps[i] || lane_gap == lanes - gaps[i])) return 1'b1;
    if (row_gap == gaps[i]) return 1'b1;
  end
  return a % lanes == b % lanes && (fold_gap == 1 || fold_gap == folds - 1);
endfunction

function bit rowcast_fits(int unsigned row, int unsigned set, int unsigned m);
  if (rowcast_set_size[set] >= RowcastSetRows) return 1'b0;
  for (int unsigned other = 0; other < m; other++)
  if (rowcast_set_of[other] == int'(set) && rowcast_neighbours(row, other)) return 1'b0;
  return 1'b1;
endfunction

// Each row goes to the smallest set it fits. When a row fits none, the rows are dealt again
// over one more set, so the sets stay about equal.
function void rowcast_partition(int unsigned m);
  int unsigned sets;
  bit dealt;
  rowcast_set_of = new[m];
  rowcast_rows   = 0;
  for (int unsigned row = 0; row < m; row++) if (rowcast_edge_lane(row % Cfg.lanes)) rowcast_rows++;
  sets = (rowcast_rows + RowcastSetRows - 1) / RowcastSetRows;

  do begin
    dealt = 1'b1;
    foreach (rowcast_set_of[row]) rowcast_set_of[row] = -1;
    rowcast_set_size.delete();
    repeat (sets) rowcast_set_size.push_back(0);
    for (int unsigned row = 0; row < m && dealt; row++) begin
      int best;
      if (!rowcast_edge_lane(row % Cfg.lanes)) continue;
      best = -1;
      foreach (rowcast_set_size[set])
      if (rowcast_fits(row, set, m) && (best < 0 || rowcast_set_size[set] < rowcast_set_size[best]))
        best = set;
      if (best < 0) dealt = 1'b0;
      else begin
        rowcast_set_of[row] = best;
        rowcast_set_size[best]++;
      end
    end
    if (!dealt) sets++;
  end while (!dealt);

  // a leave-one-out atom needs a second row
  foreach (rowcast_set_size[set])
  check(rowcast_set_size[set] >= 2, $sformatf(
        "broadcast row: set %0d has %0d rows", set, rowcast_set_size[set]));
endfunction

// DICTIONARY
// Atom 0 is a flat column, so a search that sees only zero rows takes it. Each set's
// leave-one-out atoms come before its whole-set atom, so a tie never goes to the whole set.
// Random unit columns fill the last group.
task rowcast_dictionary(int unsigned m);
  logic [31:0] words[];
  real re[];
  real im[];
  int unsigned n;
  int unsigned atom;

  rowcast_partition(m);
  rowcast_pilot = new[m];
  re = new[m];
  im = new[m];
  for (int unsigned row = 0; row < m; row++) begin
    real amplitude;
    real phase;
    amplitude = RowcastAmplitude * (0.75 + 0.25 * rand_unit());
    phase = 6.283185307179586 * rand_unit();
    rowcast_pilot[row] = rowcast_set_of[row] < 0 ?
        32'd0 : {q15(amplitude * $sin(phase)), q15(amplitude * $cos(phase))};
    re[row] = from_q15(rowcast_pilot[row][15:0]);
    im[row] = from_q15(rowcast_pilot[row][31:16]);
  end

  n = (1 + rowcast_rows + rowcast_set_size.size() + Cfg.lanes - 1) / Cfg.lanes * Cfg.lanes;
  make_dictionary(m, n, words);
  for (int unsigned row = 0; row < m; row++) words[row] = {16'd0, q15(1.0 / $sqrt(real'(m)))};

  atom = 1;
  rowcast_drop_atom = new[m];
  rowcast_whole_atom.delete();
  foreach (rowcast_set_size[set]) begin
    real energy;
    energy = 0.0;
    for (int unsigned row = 0; row < m; row++)
    if (rowcast_set_of[row] == set) energy += re[row] * re[row] + im[row] * im[row];

    // one atom per row without it, then the whole set
    for (int unsigned drop = 0; drop <= m; drop++) begin
      real scale;
      if (drop < m && rowcast_set_of[drop] != set) continue;
      scale = drop < m ? energy - re[drop] * re[drop] - im[drop] * im[drop] : energy;
      scale = scale > 0.0 ? 1.0 / $sqrt(scale) : 0.0;
      for (int unsigned row = 0; row < m; row++)
      words[atom*m+row] = rowcast_set_of[row] == set && row != drop ?
          {q15(scale * im[row]), q15(scale * re[row])} : 32'd0;
      if (drop < m) rowcast_drop_atom[drop] = atom;
      else rowcast_whole_atom.push_back(atom);
      atom++;
    end
  end
  load_dictionary(0, m, n, 32'hB0CA_0000 | m, words);
endtask

// SELECT FAULTS
function void rowcast_add_fault(string name, int kind, int amount, int group_lanes = 0,
                                int group = -1);
  rowcast_fault_t fault;
  fault.name = name;
  fault.kind = kind;
  fault.amount = amount;
  fault.group_lanes = group_lanes;
  fault.group = group;
  rowcast_fault_list.push_back(fault);
endfunction

function void rowcast_make_faults();
  int unsigned sizes[2];
  int amounts[3];
  sizes   = '{8, 16};
  amounts = '{1, 8, 16};
  rowcast_fault_list.delete();
  foreach (amounts[i]) begin
    rowcast_add_fault($sformatf("lane xor %0d", amounts[i]), RowcastLaneXor, amounts[i]);
    rowcast_add_fault($sformatf("lane + %0d", amounts[i]), RowcastLaneAdd, amounts[i]);
    rowcast_add_fault($sformatf("lane - %0d", amounts[i]), RowcastLaneAdd, -amounts[i]);
    rowcast_add_fault($sformatf("row + %0d", amounts[i]), RowcastRowAdd, amounts[i]);
    rowcast_add_fault($sformatf("row - %0d", amounts[i]), RowcastRowAdd, -amounts[i]);
  end
  rowcast_add_fault("fold + 1", RowcastFoldAdd, 1);
  rowcast_add_fault("fold - 1", RowcastFoldAdd, -1);
  rowcast_add_fault("fold + 1 wrapped", RowcastFoldWrap, 1);
  rowcast_add_fault("fold - 1 wrapped", RowcastFoldWrap, -1);
  rowcast_add_fault("zero row", RowcastZero, 0);

  // faults of one group's select, and of every group's lane select
  foreach (sizes[s]) begin
    rowcast_add_fault($sformatf("lane rotated in every group of %0d lanes", sizes[s]),
                      RowcastGroupRotate, 1, sizes[s]);
    for (int unsigned group = 0; group < Cfg.lanes / sizes[s]; group++) begin
      string where;
      where = $sformatf(" in group %0d of %0d lanes", group, sizes[s]);
      rowcast_add_fault({"lane rotated", where}, RowcastGroupRotate, 1, sizes[s], group);
      rowcast_add_fault({"next group", where}, RowcastLaneAdd, sizes[s], sizes[s], group);
      rowcast_add_fault({"fold + 1", where}, RowcastFoldAdd, 1, sizes[s], group);
    end
  end
endfunction

// The row whose element the faulty select sends in the cycle of row `row`, or -1 for zero.
function int rowcast_source(rowcast_fault_t fault, int unsigned row, int unsigned m);
  int lanes;
  int folds;
  int lane;
  int fold;
  int source;
  lanes = Cfg.lanes;
  folds = rowcast_folds();
  lane  = row % lanes;
  fold  = row / lanes;
  if (fault.group >= 0 && lane / fault.group_lanes != fault.group) return row;
  case (fault.kind)
    RowcastLaneXor: lane = lane ^ fault.amount;
    RowcastLaneAdd: lane = (lane + fault.amount + lanes) % lanes;
    RowcastGroupRotate:
    lane = lane - lane % fault.group_lanes + (lane % fault.group_lanes + 1) % fault.group_lanes;
    RowcastFoldAdd: fold = fold + fault.amount;
    RowcastFoldWrap: fold = (fold + fault.amount + folds) % folds;
    RowcastRowAdd: begin
      source = row + fault.amount;
      return source >= 0 && source < int'(m) ? source : -1;
    end
    default: return -1;
  endcase
  if (fold < 0 || fold >= folds || lane >= lanes) return -1;
  source = fold * lanes + lane;
  return source < int'(m) ? source : -1;
endfunction

// FIRST SEARCH
// The atom that the first search takes when row `row` broadcasts the element of row
// source[row] (zero for -1), by the search arithmetic of the numerics. Every atom of this
// dictionary lies in a full lane group, so every correlation goes through the broadcast row.
// changed tells whether a row with pilots broadcasts anything but its own element.
function int unsigned rowcast_pick(ref logic [31:0] pilots[], ref int source[], output bit changed);
  int unsigned m;
  int unsigned n;
  longint emant;
  int length;
  int k;
  int shift;
  longint rb_re[];
  longint rb_im[];
  longint c_re[];
  longint c_im[];
  longint best_mag;
  int unsigned best;
  m = slot_m[0];
  n = slot_n[0];

  // renormalization of the pilots
  emant = 0;
  foreach (pilots[row])
  emant += longint'($signed(pilots[row][15:0])) ** 2 + longint'($signed(pilots[row][31:16])) ** 2;
  length = 0;
  while ((emant >> length) != 0) length++;
  k = (length == 0) ? 0 : ((34 - length) >= 0 ? (34 - length) / 2 : -((length - 34 + 1) / 2));
  if (k > 45) k = 45;
  shift = (length == 0) ? 0 : (length + 2 * k + 1) / 2 - 3;
  if (shift < 0) shift = 0;
  rb_re = new[m];
  rb_im = new[m];
  foreach (pilots[row]) begin
    longint re;
    longint im;
    re = longint'($signed(pilots[row][15:0]));
    im = longint'($signed(pilots[row][31:16]));
    re = (k >= 0) ? re <<< k : square_round(re, -k, 18);
    im = (k >= 0) ? im <<< k : square_round(im, -k, 18);
    rb_re[row] = square_round(re, 2, 16);
    rb_im[row] = square_round(im, 2, 16);
  end

  // correlations of the rows that broadcast a nonzero element
  changed = 1'b0;
  for (int unsigned row = 0; row < m; row++) begin
    if (rb_re[row] == 0 && rb_im[row] == 0) continue;
    if (source[row] < 0) changed = 1'b1;
    else if (rb_re[source[row]] != rb_re[row] || rb_im[source[row]] != rb_im[row]) changed = 1'b1;
  end
  c_re = new[n];
  c_im = new[n];
  foreach (c_re[col]) begin
    c_re[col] = 0;
    c_im[col] = 0;
  end
  for (int unsigned row = 0; row < m; row++) begin
    longint b_re;
    longint b_im;
    if (source[row] < 0) continue;
    b_re = rb_re[source[row]];
    b_im = rb_im[source[row]];
    if (b_re == 0 && b_im == 0) continue;
    for (int unsigned col = 0; col < n; col++) begin
      longint p_re;
      longint p_im;
      p_re = longint'($signed(slot_words[0][col*m+row][15:0]));
      p_im = longint'($signed(slot_words[0][col*m+row][31:16]));
      c_re[col] += p_re * b_re + p_im * b_im;
      c_im[col] += p_re * b_im - p_im * b_re;
    end
  end

  // largest magnitude, lowest index on a tie
  best_mag = -1;
  best = 0;
  for (int unsigned col = 0; col < n; col++) begin
    longint re;
    longint im;
    re = square_round(c_re[col], shift, 18);
    im = square_round(c_im[col], shift, 18);
    if (re * re + im * im > best_mag) begin
      best_mag = re * re + im * im;
      best = col;
    end
  end
  return best;
endfunction

// The set's own atom must win as built, and lose to the row's leave-one-out atom when one row
// alone broadcasts zero. A select fault that gives a row of the set another element must
// change the first atom. A fault that only copies the set's elements onto other rows need not,
// so every fault is also counted as caught when any set's job catches it.
function void rowcast_check_faults(int unsigned set, ref logic [31:0] pilots[], input string what);
  int unsigned m;
  int source[];
  int unsigned pick;
  bit changed;
  m = slot_m[0];
  source = new[m];
  foreach (source[row]) source[row] = row;
  pick = rowcast_pick(pilots, source, changed);
  check(pick == rowcast_whole_atom[set], $sformatf(
        "%s: the search arithmetic takes atom %0d, the set was built for %0d",
        what,
        pick,
        rowcast_whole_atom[set]
        ));

  for (int unsigned row = 0; row < m; row++) begin
    if (rowcast_set_of[row] != int'(set)) continue;
    source[row] = -1;
    pick = rowcast_pick(pilots, source, changed);
    check(pick == rowcast_drop_atom[row], $sformatf(
          "%s: with row %0d at zero the search arithmetic takes atom %0d, not %0d",
          what,
          row,
          pick,
          rowcast_drop_atom[row]
          ));
    source[row] = row;
  end

  foreach (rowcast_fault_list[f]) begin
    foreach (source[row]) source[row] = rowcast_source(rowcast_fault_list[f], row, m);
    pick = rowcast_pick(pilots, source, changed);
    if (pick != rowcast_whole_atom[set]) rowcast_fault_caught[f] = 1'b1;
    if (!changed) continue;
    check(pick != rowcast_whole_atom[set], $sformatf(
          "%s: with the select fault '%s' the first search still takes atom %0d",
          what,
          rowcast_fault_list[f].name,
          pick
          ));
    rowcast_faults_checked++;
  end
endfunction

// TEST
task test_broadcast_row();
  int unsigned m;
  int unsigned covered;
  u_mem.configure(2, 10, 0);
  host_init();
  m = Cfg.m_max;
  rowcast_dictionary(m);
  rowcast_make_faults();
  rowcast_fault_caught = new[rowcast_fault_list.size()];
  rowcast_faults_checked = 0;
  covered = 0;

  foreach (rowcast_whole_atom[set]) begin
    logic [31:0] pilots[];
    string what;
    string rows;
    zero_pilots(m, pilots);
    rows = "";
    for (int unsigned row = 0; row < m; row++) begin
      if (rowcast_set_of[row] != set) continue;
      pilots[row] = rowcast_pilot[row];
      rows = {rows, $sformatf(" %0d.%0d", row / Cfg.lanes, row % Cfg.lanes)};
      covered++;
    end
    what = $sformatf("broadcast row set %0d (fold.lane%s)", set, rows);
    submit_job(0, 1, 32'h0, pilots);
    intend(what, -1, 1);
    check(jobs[$].support >= 1 && jobs[$].atoms[0] == rowcast_whole_atom[set], $sformatf(
          "%s: model took atom %0d, the set was built for %0d",
          what,
          jobs[$].atoms[0],
          rowcast_whole_atom[set]
          ));
    rowcast_check_faults(set, pilots, what);
    $display("broadcast row: set %0d, atom %0d, %0d rows:%s", set, rowcast_whole_atom[set],
             rowcast_set_size[set], rows);
  end
  run_batch();

  // every fault that moves the element of a row with pilots
  foreach (rowcast_fault_list[f]) begin
    bit moves;
    moves = 1'b0;
    for (int unsigned row = 0; row < m; row++)
    if (rowcast_set_of[row] >= 0 && rowcast_source(rowcast_fault_list[f], row, m) != int'(row))
      moves = 1'b1;
    if (moves)
      check(rowcast_fault_caught[f], $sformatf(
            "broadcast row: no job's first atom changes with the select fault '%s'",
            rowcast_fault_list[f].name
            ));
  end
  $display("broadcast row: %0d rows in %0d jobs at M %0d N %0d, %0d select faults checked",
           covered, rowcast_whole_atom.size(), m, slot_n[0], rowcast_faults_checked);
  if (m % Cfg.lanes == 0)
    check_eq(covered, m / Cfg.lanes * min2(Cfg.lanes, 2 * RowcastEdgeLanes),
             "rows covered by the broadcast row jobs");
  drain_check();
endtask
