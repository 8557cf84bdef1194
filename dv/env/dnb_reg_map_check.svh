// dnb_reg_map_check: checks a register block over APB against its IP-XACT description (part of
// dnb_reg_pkg). Expected values come from the description only.
//  check_reset:    every register reads its reset value in the fields hardware does not
//                  change (non-volatile), zero in write-only fields and in bits no field owns;
//  check_access:   two complementary random patterns per register: read-write fields read
//                  back what was written, read-only fields keep their value, write-only
//                  fields read zero; the register's previous read-write value is restored;
//  check_unmapped: every word offset of the 4 KB window that the description does not map
//                  answers reads and writes with PSLVERR (reads return zero), and a write with
//                  a partial PSTRB to a mapped register is refused with PSLVERR and changes
//                  nothing.
// Registers named in skip are left out of check_access (a write there would disturb the
// bench, for example a command register on a live link); write_pulses = 0 writes zeros to
// write-only fields.
class dnb_reg_map_check;
  dnb_apb_master            apb;
  dnb_ipxact_map            map;
  dnb_dv_pkg::dnb_dv_report rpt;
  string                    name;
  string                    skip         [$];
  bit                       write_pulses;
  int unsigned              n_regs;
  int unsigned              n_unmapped;

  function new(dnb_apb_master a, dnb_ipxact_map m, dnb_dv_pkg::dnb_dv_report r, string n);
    apb = a;
    map = m;
    rpt = r;
    name = n;
    write_pulses = 1;
    n_regs = 0;
    n_unmapped = 0;
  endfunction

  function bit skipped(string reg_name);
    foreach (skip[i]) if (skip[i] == reg_name) return 1;
    return 0;
  endfunction

  task check_reset();
    foreach (map.regs[i]) begin
      dnb_ipxact_reg r = map.regs[i];
      bit [31:0] v;
      bit [31:0] stable = r.mask("stable");
      apb.read(r.offset, v);
      rpt.check((v & stable) == (r.reset_value() & stable), $sformatf(
                "%s: %s reset 0x%08h, description 0x%08h (fields 0x%08h)",
                name,
                r.name,
                v & stable,
                r.reset_value() & stable,
                stable
                ));
      rpt.check((v & r.mask("wo")) == 0, $sformatf(
                "%s: %s write-only bits read 0x%08h", name, r.name, v & r.mask("wo")));
      rpt.check((v & ~r.mask("all")) == 0, $sformatf(
                "%s: %s bits outside every field read 0x%08h", name, r.name, v & ~r.mask("all")));
      n_regs++;
    end
  endtask

  task check_access();
    foreach (map.regs[i]) begin
      dnb_ipxact_reg r = map.regs[i];
      bit [31:0] old_v;
      bit [31:0] new_v;
      bit [31:0] pat;
      bit [31:0] rw = r.mask("rw");
      bit [31:0] ro_stable = r.mask("ro") & r.mask("stable");
      if (skipped(r.name)) continue;
      apb.read(r.offset, old_v);
      pat = $urandom;
      for (int k = 0; k < 2; k++) begin
        bit [31:0] wdata = (k == 0) ? pat : ~pat;
        if (!write_pulses) wdata &= ~r.mask("wo");
        // W1C fields are left alone here: the interrupt checks set and clear them.
        wdata &= ~r.mask("w1c");
        apb.write(r.offset, wdata);
        apb.read(r.offset, new_v);
        rpt.check((new_v & rw) == (wdata & rw), $sformatf(
                  "%s: %s read back 0x%08h after writing 0x%08h (read-write 0x%08h)",
                  name,
                  r.name,
                  new_v & rw,
                  wdata & rw,
                  rw
                  ));
        rpt.check((new_v & ro_stable) == (old_v & ro_stable), $sformatf(
                  "%s: %s read-only bits changed by a write: 0x%08h, were 0x%08h",
                  name,
                  r.name,
                  new_v & ro_stable,
                  old_v & ro_stable
                  ));
        rpt.check((new_v & r.mask("wo")) == 0, $sformatf(
                  "%s: %s write-only bits read 0x%08h", name, r.name, new_v & r.mask("wo")));
        rpt.check((new_v & ~r.mask("all")) == 0, $sformatf(
                  "%s: %s bits outside every field read 0x%08h after a write",
                  name,
                  r.name,
                  new_v & ~r.mask(
                      "all"
                  )
                  ));
      end
      if (rw != 0) apb.write(r.offset, old_v & rw);
    end
  endtask

  task check_unmapped();
    bit [31:0] v;
    bit err;
    dnb_ipxact_reg r;
    for (int unsigned off = 0; off < 4096; off += 4) begin
      if (map.by_offset(12'(off)) != null) continue;
      apb.access(1'b0, 12'(off), 32'h0, 4'h0, v, err);
      rpt.check(err && v == 0, $sformatf(
                "%s: unmapped 0x%03h read: PSLVERR %0b, data 0x%08h", name, off, err, v));
      apb.access(1'b1, 12'(off), $urandom, 4'hF, v, err);
      rpt.check(err, $sformatf("%s: unmapped 0x%03h write without PSLVERR", name, off));
      n_unmapped++;
    end
    // A partial write to the first register with read-write fields.
    foreach (map.regs[i]) begin
      if (map.regs[i].mask("rw") != 0 && !skipped(map.regs[i].name)) begin
        r = map.regs[i];
        break;
      end
    end
    if (r != null) begin
      bit [31:0] old_v;
      bit [31:0] new_v;
      apb.read(r.offset, old_v);
      apb.access(1'b1, r.offset, ~old_v, 4'h3, v, err);
      apb.read(r.offset, new_v);
      rpt.check(
          err && new_v == old_v, $sformatf(
          "%s: %s partial write: PSLVERR %0b, 0x%08h became 0x%08h", name, r.name, err, old_v, new_v
          ));
    end
  endtask
endclass
