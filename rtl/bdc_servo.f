rtl/bdc_pkg.sv
rtl/time/bdc_servo.sv
