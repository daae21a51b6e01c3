"""Turn the PASS and FAIL lines of the library testbench's log into JUnit XML."""

import sys
import xml.etree.ElementTree as ET

log_path, xml_path = sys.argv[1], sys.argv[2]
suite = ET.Element("testsuite", name="tb_common")
summary = False
for line in open(log_path):
    words = line.split()
    if len(words) >= 2 and words[0] in ("PASS", "FAIL"):
        case = ET.SubElement(suite, "testcase", classname="tb_common", name=words[1])
        if words[0] == "FAIL":
            ET.SubElement(case, "failure", message=line.strip())
    if line.startswith("tb_common: ") and line.rstrip().endswith("failed"):
        summary = True
if not summary:
    # No closing line means the simulation stopped early: that is a failure too
    case = ET.SubElement(suite, "testcase", classname="tb_common", name="run_to_end")
    ET.SubElement(case, "failure", message="the log has no closing summary line")
root = ET.Element("testsuites")
root.append(suite)
ET.ElementTree(root).write(xml_path, encoding="unicode", xml_declaration=True)
