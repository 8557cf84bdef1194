// dnb_ipxact_reg: one register of an IP-XACT description (part of dnb_reg_pkg): name, byte
// offset and fields, with the masks the register checks need.
class dnb_ipxact_reg;
  string                  name;
  bit              [11:0] offset;
  dnb_ipxact_field        fields [$];

  function new();
    name   = "";
    offset = '0;
  endfunction

  // Bits of every field of the given kind ("all", "rw", "w1c", "wo", "ro", "stable": readable
  // and not volatile).
  function bit [31:0] mask(string kind);
    bit [31:0] m = '0;
    foreach (fields[i]) begin
      dnb_ipxact_field f = fields[i];
      if (kind == "all" || (kind == "rw" && f.plain_rw()) || (kind == "w1c" && f.w1c()) ||
          (kind == "wo" && !f.readable()) || (kind == "ro" && f.access == "read-only") ||
          (kind == "stable" && f.readable() && !f.is_volatile)) begin
        m |= f.mask();
      end
    end
    return m;
  endfunction

  // Reset value of the whole register (fields placed at their offsets).
  function bit [31:0] reset_value();
    bit [31:0] v = '0;
    foreach (fields[i]) v |= (fields[i].reset << fields[i].lsb) & fields[i].mask();
    return v;
  endfunction
endclass
