rtl/mount/dcf_mount_pkg.sv
rtl/mount/dcf_format.sv
rtl/mount/dcf_mount_root.sv
rtl/mount/dcf_mount_load.sv
rtl/mount/dcf_mount_clear.sv
rtl/mount/dcf_mount_scan.sv
rtl/mount/dcf_mount_replay.sv
rtl/mount/dcf_mount_rebuild.sv
rtl/mount/dcf_mount_resume.sv
rtl/mount/dcf_mount.sv
