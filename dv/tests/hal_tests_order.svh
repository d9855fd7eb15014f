  function automatic hal_test select_order_test(string name);
    case (name)
      default: return null;
    endcase
  endfunction
