// Latur-L2 progress bounds
// Included by the checkers, the testbench and the proof harness, after lt_defs.vh and lt_regs.vh.
// The links are those of the chains in Formal verification, Progress bounds.

// Cycles for which one pass holds its set
localparam BOUND_SET_HOLD = 10;

// Reference environment of the specified bounds
localparam BOUND_PROBE_TAKE = 2;
localparam BOUND_PROBE_ANSWER = 4;
localparam BOUND_HOME_READ = 72;
localparam BOUND_HOME_WRITE = 32;
localparam BOUND_FABRIC_STALL = 8;

// Return the probe round trip, behind one probe of every other issuer to the same core
function automatic integer lt_bound_probe;
  input integer banks;
  input integer mshrs;
  input integer probe_take;
  input integer probe_answer;
  begin
    lt_bound_probe = (banks * (mshrs + WBB_ENTRIES) + SNP_ENTRIES + 1) * probe_take + probe_answer;
  end
endfunction

// Return the wait for a response slot of the core in its bank
function automatic integer lt_bound_slot;
  input integer banks;
  begin
    lt_bound_slot = 13 + 2 * banks;
  end
endfunction

// Return the wait for a snoop probe phase of the line
function automatic integer lt_bound_snoop_phase;
  input integer banks;
  input integer mshrs;
  input integer probe_take;
  input integer probe_answer;
  begin
    lt_bound_snoop_phase = lt_bound_probe(banks, mshrs, probe_take, probe_answer) + 7 +
        (mshrs + 1) * BOUND_SET_HOLD;
  end
endfunction

// Return one urgent wait, with a suspension for every response slot and two snoop probe phases
function automatic integer lt_bound_urgent;
  input integer banks;
  input integer mshrs;
  input integer probe_take;
  input integer probe_answer;
  begin
    lt_bound_urgent = (RB_SLOTS + 3) * BOUND_SET_HOLD + RB_SLOTS * lt_bound_slot(banks) +
        2 * lt_bound_snoop_phase(banks, mshrs, probe_take, probe_answer);
  end
endfunction

// Return one turn of a new request or one wake
function automatic integer lt_bound_turn;
  input integer banks;
  input integer mshrs;
  input integer probe_take;
  input integer probe_answer;
  begin
    lt_bound_turn = T0_REQ_URGENT + 2 * lt_bound_urgent(banks, mshrs, probe_take, probe_answer);
  end
endfunction

// Return the time from an MSHR holding its data to the T4 of its completion pass
function automatic integer lt_bound_completion;
  input integer banks;
  input integer mshrs;
  input integer probe_take;
  input integer probe_answer;
  begin
    lt_bound_completion = lt_bound_probe(banks, mshrs, probe_take, probe_answer) + (mshrs + 2) *
        BOUND_SET_HOLD + lt_bound_snoop_phase(banks, mshrs, probe_take, probe_answer) + 4;
  end
endfunction

// Return the time from an MSHR allocation to the T4 of its completion pass
function automatic integer lt_bound_mshr;
  input integer banks;
  input integer mshrs;
  input integer probe_take;
  input integer probe_answer;
  input integer home_read;
  begin
    lt_bound_mshr = lt_bound_completion(banks, mshrs, probe_take, probe_answer) + 2 + home_read +
        2 * banks * mshrs;
  end
endfunction

// Return the longest park behind an MSHR or a WBB entry of the line
function automatic integer lt_bound_park;
  input integer banks;
  input integer mshrs;
  input integer probe_take;
  input integer probe_answer;
  input integer home_read;
  input integer home_write;
  integer by_mshr;
  integer by_wbb;
  begin
    by_mshr = lt_bound_mshr(banks, mshrs, probe_take, probe_answer, home_read);
    by_wbb = lt_bound_probe(banks, mshrs, probe_take, probe_answer) + home_write;
    lt_bound_park = (by_mshr > by_wbb) ? by_mshr : by_wbb;
  end
endfunction

// Return the bound from a request's acceptance to its last response transfer
function automatic integer lt_request_bound;
  input integer cores;
  input integer banks;
  input integer mshrs;
  input integer probe_take;
  input integer probe_answer;
  input integer home_read;
  input integer home_write;
  begin
    lt_request_bound = 7 +
        2 * cores * RB_SLOTS * lt_bound_turn(banks, mshrs, probe_take, probe_answer) +
        lt_bound_park(banks, mshrs, probe_take, probe_answer, home_read, home_write) +
        lt_bound_mshr(banks, mshrs, probe_take, probe_answer, home_read) + lt_bound_slot(banks);
  end
endfunction

// Return the bound on cycles without a finished request while any is open
function automatic integer lt_progress_bound;
  input integer banks;
  input integer mshrs;
  input integer probe_take;
  input integer probe_answer;
  input integer home_read;
  input integer home_write;
  begin
    lt_progress_bound = 2 * lt_bound_turn(banks, mshrs, probe_take, probe_answer) +
        lt_bound_probe(banks, mshrs, probe_take, probe_answer) + home_write +
        lt_bound_mshr(banks, mshrs, probe_take, probe_answer, home_read) + lt_bound_slot(banks);
  end
endfunction

// Return the bound from a snoop's transfer on FSNP to its answer
function automatic integer lt_snoop_bound;
  input integer banks;
  input integer mshrs;
  input integer probe_take;
  input integer probe_answer;
  input integer fabric_stall;
  integer lookup;
  begin
    lookup = 2 * lt_bound_urgent(banks, mshrs, probe_take, probe_answer) +
        (mshrs + 1) * BOUND_SET_HOLD + 1;
    lt_snoop_bound = 2 + 2 * lookup + lt_bound_completion(banks, mshrs, probe_take, probe_answer) +
        lt_bound_probe(banks, mshrs, probe_take, probe_answer) + (mshrs + 3) * BOUND_SET_HOLD + 1 +
        4 + 2 + 2 * fabric_stall;
  end
endfunction
