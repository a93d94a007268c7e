# Clarkston-SDE

Stereo depth and view-synthesis engine in synthesizable SystemVerilog. It takes two rectified 10-bit 4:2:2 camera streams, estimates disparity in both directions with hierarchical block matching, and renders one view per eye, line by line, at a fixed line latency.

The specification is in `doc/interface.rst` (ports, registers, resets) and `doc/design.rst` (microarchitecture and arithmetic). The units are being built against the shared package `rtl/csd_pkg.sv`; what is not built yet is listed in `doc/known_issues.rst`.
