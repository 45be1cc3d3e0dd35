[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . kmr_hazard_cam.v kmr_hazard_cam_match.v kmr_hazard_cam_props.sv --top kmr_hazard_cam -G ENTRIES=4 -G LINE_W=4
prep -top kmr_hazard_cam

[files]
rtl/include/kmr_defs.vh
rtl/engine/kmr_hazard_cam.v
rtl/engine/kmr_hazard_cam_match.v
formal/cam/kmr_hazard_cam_props.sv
