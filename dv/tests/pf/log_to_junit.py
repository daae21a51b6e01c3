"""Turn the log of the nh_pf bench into JUnit XML with one test case."""

import sys
import xml.etree.ElementTree as ET

log_path, xml_path = sys.argv[1], sys.argv[2]
lines = open(log_path).read().splitlines()
errors = [line for line in lines if line.startswith("%Error") or "Assertion failed" in line]
finished = any(line.startswith("nh_fv_pf_tb: finished") for line in lines)
suite = ET.Element("testsuite", name="nh_fv_pf_tb")
case = ET.SubElement(suite, "testcase", classname="nh_fv_pf_tb", name="random")
if errors:
    ET.SubElement(case, "failure", message=errors[0].strip())
elif not finished:
    # No finished line means the run stopped early or missed a trigger
    ET.SubElement(case, "failure", message="the log has no finished line")
root = ET.Element("testsuites")
root.append(suite)
ET.ElementTree(root).write(xml_path, encoding="unicode", xml_declaration=True)
