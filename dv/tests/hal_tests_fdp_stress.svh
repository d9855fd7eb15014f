  function automatic hal_test select_fdp_stress_test(string name);
    case (name)
      default: return null;
    endcase
  endfunction
