+define+BS_GATE_RTL
+define+BS_GATE_LAYOUT
-f dv/gate/flat/sri.f
