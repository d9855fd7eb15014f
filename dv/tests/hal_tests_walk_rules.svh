  function automatic hal_test select_walk_rules_test(string name);
    case (name)
      default: return null;
    endcase
  endfunction
