  // sgl lists

  function automatic hal_test select_sgl_test(string name);
    case (name)
      default: return null;
    endcase
  endfunction
