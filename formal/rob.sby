[tasks]
depth4 prove_task default
depth8 prove_task
reach

[options]
prove_task: mode prove
prove_task: depth 2
reach: mode cover
reach: depth 10

[engines]
prove_task: smtbmc --nomem yices
reach: smtbmc yices

[script]
prove_task: read_slang --top ij2_disp_rob_prop -I small ij2_secded_model.sv ij2_vote_bit.v ij2_live.v ij2_ram_sp.v ij2_disp_rob.v ij2_fv_queue.sv ij2_disp_rob_prop.sv
reach: read_slang -DCOVER --top ij2_disp_rob_prop -I small ij2_secded_model.sv ij2_vote_bit.v ij2_live.v ij2_ram_sp.v ij2_disp_rob.v ij2_fv_queue.sv ij2_disp_rob_prop.sv
prep -top ij2_disp_rob_prop

[files]
formal/ij2_secded_model.sv
rtl/ij2_vote_bit.v
rtl/ij2_live.v
rtl/ij2_ram_sp.v
rtl/ij2_disp_rob.v
formal/ij2_fv_queue.sv
formal/ij2_disp_rob_prop.sv

--pycode-begin--
# Shrink the buffer by rewriting its two size constants in copies of the shared headers, and stop
# if either constant is not found, so that the proof never runs at full size unnoticed. The index
# width is a port-width macro, and the depth a localparam.
import os, re
entries = 8 if task == "depth8" else 4
include = os.path.join(os.path.dirname(os.path.abspath(sbyfile)), "..", "rtl", "include")
sizes = {"IJ2_JOBID_W": entries.bit_length() - 1, "IJ2_ROB_DEPTH": entries}
found = set()
for header in ("ij2_widths.vh", "ij2_defs.vh"):
    lines = []
    for line in open(os.path.join(include, header)):
        line = line.rstrip("\n")
        for name, value in sizes.items():
            line, count = re.subn(r"^(localparam %s = )\d+;" % name, r"\g<1>%d;" % value, line)
            line, defined = re.subn(r"^(`define %s )\d+$" % name, r"\g<1>%d" % value, line)
            if count or defined:
                found.add(name)
        lines.append(line)
    output("[file small/%s]" % header)
    for line in lines:
        output(line)
if found != set(sizes):
    raise SystemExit("rob.sby: size constants not found in the shared headers: %s" % sorted(set(sizes) - found))
--pycode-end--
