import os
import sys


def expand(repo, flist, files, incdirs):
    with open(os.path.join(repo, flist)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("+incdir+"):
                for folder in line[len("+incdir+"):].split("+"):
                    if folder and folder not in incdirs:
                        incdirs.append(folder)
            elif line.startswith("-f "):
                expand(repo, line[3:].strip(), files, incdirs)
            elif line not in files:
                files.append(line)


# usage: flist.py REPO UNIT [--incdirs]
repo, unit = sys.argv[1], sys.argv[2]
want_incdirs = "--incdirs" in sys.argv[3:]
name = unit[3:] if unit.startswith("fi_") else unit
files = []
incdirs = []
expand(repo, "rtl/lib/lib.f", files, incdirs)
if unit == "fi_irx":
    expand(repo, "rtl/fi_irx.f", files, incdirs)
elif name != "lib":
    expand(repo, "rtl/%s/%s.f" % (name, name), files, incdirs)
chosen = incdirs if want_incdirs else files
print(" ".join(os.path.join(repo, item) for item in chosen))
