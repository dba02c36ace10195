// included inside module bodies, so there is no include guard

function automatic slot_before;
  input [`FI_SLOT_W-1:0] slot_a;
  input [`FI_SYM_W-1:0] sym_a;
  input [`FI_SLOT_W-1:0] slot_b;
  input [`FI_SYM_W-1:0] sym_b;
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign of the distance is needed
  reg [`FI_SLOT_W-1:0] diff;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    diff = slot_a - slot_b;
    if (slot_a != slot_b) begin
      slot_before = diff[`FI_SLOT_W-1];
    end else begin
      slot_before = (sym_a < sym_b);
    end
  end
endfunction

function automatic [`FI_PAGE_W-1:0] page_of;
  input [`FI_NSYM*`FI_PAGE_W-1:0] map;
  input [`FI_SYM_W-1:0] sym;
  begin
    page_of = map[`FI_PAGE_W*sym+:`FI_PAGE_W];
  end
endfunction

function automatic [1:0] reader_amount;
  input ls_bit;
  input eq_bit;
  input ssb_bit;
  input hold_bit;
  begin
    reader_amount = {1'b0, ls_bit} + {1'b0, eq_bit} + {1'b0, ssb_bit} + {1'b0, hold_bit};
  end
endfunction
