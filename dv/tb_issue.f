-F ../rtl/avc_issue.f
+incdir+issue
issue/avc_issue_tb_pkg.sv
issue/tb_issue.sv
