import os
import sys


def expand(repo, flist, out):
    with open(os.path.join(repo, flist)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line or line.startswith("+incdir"):
                continue
            if line.startswith("-f "):
                expand(repo, line[3:].strip(), out)
            elif line not in out:
                out.append(line)


repo, unit = sys.argv[1], sys.argv[2]
name = unit[3:] if unit.startswith("fi_") else unit
files = []
expand(repo, "rtl/lib/lib.f", files)
if unit == "fi_irx":
    expand(repo, "rtl/fi_irx.f", files)
else:
    expand(repo, "rtl/%s/%s.f" % (name, name), files)
print(" ".join(os.path.join(repo, f) for f in files))
