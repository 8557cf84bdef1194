"""PeakRDL exporter: the register map as a SystemVerilog package of constants.

For each register of the top address map: <REG>_OFFSET; for each field: <REG>_<FIELD>_LSB,
<REG>_<FIELD>_WIDTH and <REG>_<FIELD>_RESET (the field's reset value, not shifted). Loaded by
PeakRDL through rtl/regs/peakrdl.toml (make regs); it writes a constant table and no logic.
"""
from peakrdl.plugins.exporter import ExporterSubcommandPlugin
from systemrdl.node import RegNode


class SvFieldsExporter(ExporterSubcommandPlugin):
    short_desc = "Export register offsets and field positions as a SystemVerilog package"

    def add_exporter_arguments(self, arg_group):
        arg_group.add_argument("--package", required=True, help="package name")
        arg_group.add_argument("--addr-bits", type=int, default=12, help="offset width")

    def do_export(self, top_node, options):
        abits = options.addr_bits
        digits = (abits + 3) // 4
        out = [
            f"// {options.package}: offsets and field positions of the register map, generated",
            "// by make regs (PeakRDL, exporter rtl/regs/peakrdl_sv_fields.py) from",
            "// rtl/regs/dnb_regs.rdl with Baseband-DFE's parameters; do not edit. Reset values",
            "// that the configuration sets (CAP0, CAP1, CTRL.RATE_CAP) are Baseband-DFE's: the",
            "// RTL takes those from its configuration. No logic, no latency.",
            f"package {options.package};",
            "",
        ]
        for reg in top_node.descendants(unroll=True):
            if not isinstance(reg, RegNode):
                continue
            name = reg.inst_name.upper()
            out.append(f"  // {name}")
            out.append(f"  localparam logic [{abits - 1}:0] {name}_OFFSET = "
                       f"{abits}'h{reg.address_offset:0{digits}X};")
            for fld in reg.fields():
                fname = f"{name}_{fld.inst_name.upper()}"
                reset = fld.get_property("reset") or 0
                out.append(f"  localparam int unsigned {fname}_LSB = {fld.lsb};")
                out.append(f"  localparam int unsigned {fname}_WIDTH = {fld.width};")
                out.append(f"  localparam logic [31:0] {fname}_RESET = 32'h{reset:08X};")
            out.append("")
        out[-1] = "endpackage"
        with open(options.output, "w", encoding="utf-8") as f:
            f.write("\n".join(out) + "\n")
