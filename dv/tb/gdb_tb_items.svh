// =============================================================================
// gdb_tb_items.svh : testbench transactions and the pass/fail tally
// =============================================================================

// ===========================================================================
// Pass and fail tally
// ===========================================================================

class gdb_tally;

  int unsigned passed;
  int unsigned failed;
  int unsigned max_messages   = 100;
  string       first_failure;

  function void pass();
    passed++;
  endfunction

  function void fail(string text);
    if (failed == 0) first_failure = text;
    failed++;
    if (failed <= max_messages) begin
      $display("ERROR: %s", text);
    end else if (failed == max_messages + 1) begin
      $display("further failures are counted but not printed");
    end
  endfunction

  function void check(bit condition, string text);
    if (condition) pass();
    else fail(text);
  endfunction

endclass

// ===========================================================================
// Grant list as seen at a framer
// ===========================================================================

class gdb_grant_list;

  int unsigned port;
  longint      first_cycle;  // model cycle of the first word
  longint      last_cycle;  // model cycle of the word with o_grant_last
  longint      first_tick;  // the same two edges counted from time zero
  longint      last_tick;
  bit          fallback;  // o_grant_fallback of the first word
  bit          fallback_mixed;  // o_grant_fallback changed inside the list
  grant_t      grants                                                      [$];

  function int unsigned frame_tag();
    return grants.size() != 0 ? int'(grants[0].frame_tag) : 0;
  endfunction

  function int unsigned payload_words();
    int unsigned total;
    foreach (grants[i]) total += grants[i].size;
    return total;
  endfunction

  function string describe();
    string text;
    text = $sformatf(
        "port %0d tag %0d%s, %0d grants, cycles %0d..%0d",
        port,
        frame_tag(),
        fallback ? " fallback" : "",
        grants.size(),
        first_cycle,
        last_cycle
    );
    foreach (grants[i]) begin
      text = {text, "\n  ", grant_text(grants[i])};
    end
    return text;
  endfunction

endclass

function automatic string grant_text(grant_t grant);
  return $sformatf(
      "alloc %0d onu %0d start %0d size %0d prof %0d rep %0d mgmt %0d first %0d last %0d fb %0d kind %0d tag %0d",
      grant.alloc,
      grant.onu,
      grant.start,
      grant.size,
      grant.profile,
      grant.report,
      grant.mgmt,
      grant.first_of_burst,
      grant.last_of_burst,
      grant.fallback,
      grant.kind,
      grant.frame_tag
  );
endfunction

// ===========================================================================
// Host event for the reference model
// ===========================================================================

typedef enum int {
  HOST_LIVE,
  HOST_COMMIT,
  HOST_RANGING
} host_event_kind_e;

// Host-side effects are stamped with the edge of their APB transfer and
// handed to the scoreboard, which passes them to the model in cycle order.
class gdb_host_event;

  host_event_kind_e        kind;
  int unsigned             port;
  int unsigned             onu;
  int unsigned             word;
  logic             [31:0] data;
  gdb_ref_tables           tables;
  longint                  cycle;

endclass
