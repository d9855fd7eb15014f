  // corner cases, measured

  function automatic hal_test select_corners_test(string name);
    case (name)
      default: return null;
    endcase
  endfunction
