  function automatic hal_test select_fdp_test(string name);
    case (name)
      default: return null;
    endcase
  endfunction
