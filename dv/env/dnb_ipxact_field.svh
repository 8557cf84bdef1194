// dnb_ipxact_field: one field of a register as an IP-XACT description gives it (part of
// dnb_reg_pkg): bit offset and width, reset value, access ("read-write", "read-only",
// "write-only"), modified write value ("oneToClear" for W1C, empty otherwise) and whether
// hardware changes it (volatile).
class dnb_ipxact_field;
  string              name;
  int unsigned        lsb;
  int unsigned        width;
  bit          [31:0] reset;
  string              access;
  string              modified_write;
  bit                 is_volatile;

  function new();
    name = "";
    lsb = 0;
    width = 0;
    reset = '0;
    access = "read-write";
    modified_write = "";
    is_volatile = 0;
  endfunction

  // The field's bits within the register.
  function bit [31:0] mask();
    bit [31:0] ones = (width >= 32) ? '1 : ((32'd1 << width) - 32'd1);
    return ones << lsb;
  endfunction

  function bit readable();
    return access != "write-only";
  endfunction

  // A plain read-write field (no write side effect).
  function bit plain_rw();
    return access == "read-write" && modified_write == "";
  endfunction

  function bit w1c();
    return access == "read-write" && modified_write == "oneToClear";
  endfunction
endclass
