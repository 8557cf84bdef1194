// dnb_ipxact_map: the registers of an IP-XACT description, read from the XML file that PeakRDL
// generates from rtl/regs/dnb_regs.rdl (part of dnb_reg_pkg). The reader takes one element per
// line, as that generator writes them: register, field, name, addressOffset, bitOffset,
// bitWidth, access, modifiedWriteValue, volatile and the reset value; numbers in Verilog
// notation ('h..) or decimal. A file that cannot be opened or holds no register fails load().
class dnb_ipxact_map;
  dnb_ipxact_reg regs[$];

  // Position of sub in s, or -1.
  static function int find(string s, string sub);
    int n = sub.len();
    for (int i = 0; i + n <= s.len(); i++) begin
      if (s.substr(i, i + n - 1) == sub) return i;
    end
    return -1;
  endfunction

  // The text of <ipxact:tag>text</ipxact:tag> on the line, if the line has that element.
  static function bit element(string line, string tag, output string text);
    string open_t = {"<ipxact:", tag, ">"};
    string close_t = {"</ipxact:", tag, ">"};
    int a = find(line, open_t);
    int b;
    text = "";
    if (a < 0) return 0;
    b = find(line, close_t);
    if (b < 0) return 0;
    text = line.substr(a + open_t.len(), b - 1);
    return 1;
  endfunction

  static function bit [31:0] number(string text);
    bit [31:0] v = '0;
    if (text.len() > 2 && text.substr(0, 1) == "'h") begin
      void'($sscanf(text.substr(2, text.len() - 1), "%h", v));
    end else begin
      void'($sscanf(text, "%d", v));
    end
    return v;
  endfunction

  function bit load(string path);
    int fd;
    string line;
    string text;
    dnb_ipxact_reg r;
    dnb_ipxact_field f;
    bit in_reg = 0;
    bit in_field = 0;
    regs.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (find(line, "<ipxact:register>") >= 0) begin
        r = new();
        in_reg = 1;
      end else if (find(line, "</ipxact:register>") >= 0) begin
        regs.push_back(r);
        in_reg = 0;
      end else if (in_reg && find(line, "<ipxact:field>") >= 0) begin
        f = new();
        in_field = 1;
      end else if (in_field && find(line, "</ipxact:field>") >= 0) begin
        r.fields.push_back(f);
        in_field = 0;
      end else if (in_reg && element(line, "name", text)) begin
        if (in_field) f.name = text;
        else r.name = text;
      end else if (in_reg && !in_field && element(line, "addressOffset", text)) begin
        r.offset = 12'(number(text));
      end else if (in_field && element(line, "bitOffset", text)) begin
        f.lsb = number(text);
      end else if (in_field && element(line, "bitWidth", text)) begin
        f.width = number(text);
      end else if (in_field && element(line, "access", text)) begin
        f.access = text;
      end else if (in_field && element(line, "modifiedWriteValue", text)) begin
        f.modified_write = text;
      end else if (in_field && element(line, "volatile", text)) begin
        f.is_volatile = (text == "true");
      end else if (in_field && element(line, "value", text)) begin
        f.reset = number(text);
      end
    end
    $fclose(fd);
    return regs.size() != 0;
  endfunction

  function dnb_ipxact_reg by_name(string name);
    foreach (regs[i]) if (regs[i].name == name) return regs[i];
    return null;
  endfunction

  function dnb_ipxact_reg by_offset(bit [11:0] offset);
    foreach (regs[i]) if (regs[i].offset == offset) return regs[i];
    return null;
  endfunction
endclass
