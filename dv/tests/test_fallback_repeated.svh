// =============================================================================
// test_fallback_repeated.svh : runs of two, three and ten missed deadlines
// =============================================================================

// Each run ends with a complete list, so every run is followed by recovery
class test_fallback_repeated extends test_fallback_missed_deadline;

  function new();
    super.new("test_fallback_repeated");
    missed = '{0, 1, 1, 0, 1, 1, 1, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0};
  endfunction

endclass
