TESTS += image_directed image_random image_short

image_directed_FILES := dv/unit/image/bdc_image_tb.f
image_directed_TOP := bdc_image_tb
image_directed_SEEDS := 1 2
image_directed_PLUSARGS := +test=directed
image_directed_UNIT := image

image_random_FILES := dv/unit/image/bdc_image_tb.f
image_random_TOP := bdc_image_tb
image_random_SEEDS := 1 2 3
image_random_PLUSARGS := +test=random
image_random_UNIT := image

image_short_FILES := dv/unit/image/bdc_image_tb.f
image_short_TOP := bdc_image_tb
image_short_SEEDS := 1 2 3
image_short_PLUSARGS := +test=short
image_short_UNIT := image

# the image units lint on their own until the top level takes them in
LINT_GROUPS += IMAGE_MEM IMAGE_PORT
IMAGE_MEM_FILES := rtl/bdc_image_mem.f
IMAGE_MEM_TOP := bdc_image_mem
IMAGE_PORT_FILES := rtl/bdc_image_port.f
IMAGE_PORT_TOP := bdc_image_port
